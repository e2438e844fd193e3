#include <stdlib.h>

#include "rc.h"

static int clip3(int low, int high, int value) {
  return value < low ? low : value > high ? high : value;
}

/* log2 in eighths */
int rc_log2(uint64_t x) {
  int p = 63;

  if (x == 0) return 0;
  while (!((x >> p) & 1)) p--;
  int f = p >= 3 ? (int)((x >> (p - 3)) & 7) : (int)((x << (3 - p)) & 7);
  return 8 * p + f;
}

/* Right shifts below are on values that can be negative, and C leaves that to the compiler,
   so they are written as floor divisions. */
static int shift_floor(int value, int shift) {
  int divisor = 1 << shift;

  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

int rc_row_step(uint64_t used, uint64_t row_bits, int rows_left, uint32_t target) {
  if (used >= target) return 6;
  if (row_bits == 0) return -6;
  int difference = rc_log2(row_bits * (uint64_t)rows_left) - rc_log2(target - used);
  return clip3(-6, 6, shift_floor(3 * difference + 2, 2));
}

static int activity_log(int activity) { return activity >= 1 ? rc_log2((uint64_t)activity) : 0; }

int rc_offset(int strength, int activity, int average) {
  return clip3(-6, 6, shift_floor(strength * (activity_log(activity) - (average >> 3)) + 8, 4));
}

int rc_next_average(int activity, int average) {
  return average + shift_floor((activity_log(activity) << 3) - average, 4);
}

void rc_frame_start(rate_control *rc, const rc_settings *settings, int width_mbs, int height_mbs) {
  rc_free(rc);
  rc->settings = *settings;
  rc->width_mbs = width_mbs;
  rc->height_mbs = height_mbs;
  rc->next_addr = 0;
  rc->average = 0;
  rc->row_qp = (int *)calloc((size_t)height_mbs, sizeof(int));
  rc->row_dq = (int *)calloc((size_t)height_mbs, sizeof(int));
  rc->row_bits = (uint64_t *)calloc((size_t)height_mbs, sizeof(uint64_t));
  rc->row_count = (int *)calloc((size_t)height_mbs, sizeof(int));
  for (int row = 0; row < height_mbs; row++) rc->row_qp[row] = -1;
}

void rc_free(rate_control *rc) {
  free(rc->row_qp);
  free(rc->row_dq);
  free(rc->row_bits);
  free(rc->row_count);
  rc->row_qp = rc->row_dq = rc->row_count = NULL;
  rc->row_bits = NULL;
}

/* row qp from the bits of rows 0 to row - 2 */
static int start_row(rate_control *rc, int row) {
  const rc_settings *s = &rc->settings;
  uint64_t used = 0;

  if (!s->enable || row < 2) {
    rc->row_qp[row] = s->qp;
    return 0;
  }
  for (int previous = 0; previous <= row - 2; previous++) {
    if (rc->row_count[previous] != rc->width_mbs) return -1;
    used += rc->row_bits[previous];
  }
  rc->row_dq[row] = rc_row_step(used, rc->row_bits[row - 2], rc->height_mbs - row + 1, s->target);
  rc->row_qp[row] = clip3(s->qp_min, s->qp_max, rc->row_qp[row - 2] + rc->row_dq[row]);
  return 0;
}

/* Macroblocks come in raster order. Returns -1 when the order is broken or the bits that the
   row needs have not all been added. */
int rc_macroblock_qp(rate_control *rc, int addr, int activity) {
  const rc_settings *s = &rc->settings;
  int row = addr / rc->width_mbs;

  if (addr != rc->next_addr || row >= rc->height_mbs) return -1;
  if (addr % rc->width_mbs == 0 && start_row(rc, row) != 0) return -1;
  rc->next_addr++;

  if (s->qp_list) return s->qp_list[addr];
  if (!s->enable) return s->qp;

  int offset = 0;
  if (addr == 0) rc->average = activity_log(activity) << 3;
  if (s->strength > 0) offset = rc_offset(s->strength, activity, rc->average);
  rc->average = rc_next_average(activity, rc->average);
  return clip3(s->qp_min, s->qp_max, rc->row_qp[row] + offset);
}

int rc_add_bits(rate_control *rc, int addr, long bits) {
  int row = addr / rc->width_mbs;

  if (addr < 0 || row >= rc->height_mbs || bits < 0 || rc->row_count[row] >= rc->width_mbs)
    return -1;
  rc->row_bits[row] += (uint64_t)bits;
  rc->row_count[row]++;
  return 0;
}

int rc_row_qp(const rate_control *rc, int row) {
  return row >= 0 && row < rc->height_mbs ? rc->row_qp[row] : -1;
}
