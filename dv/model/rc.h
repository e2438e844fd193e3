#ifndef ALR_RC_H
#define ALR_RC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  int enable;
  uint32_t target;
  int qp;
  int qp_min;
  int qp_max;
  int strength;
  const uint8_t *qp_list;
} rc_settings;

typedef struct {
  rc_settings settings;
  int width_mbs;
  int height_mbs;
  int next_addr;
  int rows_ready;
  int average;
  int *row_qp;
  int *row_dq;
  uint64_t *row_bits;
  int *row_count;
} rate_control;

int rc_log2(uint64_t x);
int rc_row_step(uint64_t used, uint64_t row_bits, int rows_left, uint32_t target);
int rc_offset(int strength, int activity, int average);
int rc_next_average(int activity, int average);

void rc_frame_start(rate_control *rc, const rc_settings *settings, int width_mbs, int height_mbs);
int rc_macroblock_qp(rate_control *rc, int addr, int activity);
int rc_add_bits(rate_control *rc, int addr, long bits);
int rc_row_qp(const rate_control *rc, int row);
void rc_free(rate_control *rc);

#ifdef __cplusplus
}
#endif

#endif
