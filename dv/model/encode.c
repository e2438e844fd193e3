#include <limits.h>
#include <stdlib.h>
#include <string.h>

#include "model.h"

static int clip_pixel(int value) { return value < 0 ? 0 : value > 255 ? 255 : value; }

static int block4_x(int block) { return 8 * ((block >> 2) & 1) + 4 * (block & 1); }
static int block4_y(int block) { return 8 * (block >> 3) + 4 * ((block >> 1) & 1); }

/* reference samples */
static int luma_sample(const frame_state *frame, int x, int y, int source_below) {
  const picture *plane = y > source_below ? &frame->source : &frame->recon;

  return plane->y[y * plane->luma_stride + x];
}

/* With coarse set, only the line above the macroblock comes from the reconstruction. */
static void gather8(const frame_state *frame, const mb_record *mb, int block, int coarse,
                    ref_samples *refs) {
  int x0 = 16 * mb->x + 8 * (block & 1);
  int y0 = 16 * mb->y + 8 * (block >> 1);
  int source_below = coarse ? 16 * mb->y - 1 : INT_MAX;

  memset(refs, 0, sizeof(*refs));
  refs->has_top = (block >> 1) ? 1 : mb->avail_b;
  refs->has_left = (block & 1) ? 1 : mb->avail_a;
  refs->has_topright = block == 0 ? mb->avail_b : block == 1 ? mb->avail_c : block == 2;
  refs->has_corner = block == 0   ? mb->avail_d
                     : block == 1 ? mb->avail_b
                     : block == 2 ? mb->avail_a
                                  : 1;

  if (refs->has_top)
    for (int i = 0; i < 8; i++) refs->top[i] = luma_sample(frame, x0 + i, y0 - 1, source_below);
  if (refs->has_topright)
    for (int i = 8; i < 16; i++) refs->top[i] = luma_sample(frame, x0 + i, y0 - 1, source_below);
  if (refs->has_left)
    for (int i = 0; i < 8; i++) refs->left[i] = luma_sample(frame, x0 - 1, y0 + i, source_below);
  if (refs->has_corner) refs->corner = luma_sample(frame, x0 - 1, y0 - 1, source_below);
}

static void gather16(const frame_state *frame, const mb_record *mb, int coarse,
                     ref_samples *refs) {
  int x0 = 16 * mb->x;
  int y0 = 16 * mb->y;
  int source_below = coarse ? y0 - 1 : INT_MAX;

  memset(refs, 0, sizeof(*refs));
  refs->has_top = mb->avail_b;
  refs->has_left = mb->avail_a;
  refs->has_corner = mb->avail_d;
  for (int i = 0; i < 16; i++) {
    if (refs->has_top) refs->top[i] = luma_sample(frame, x0 + i, y0 - 1, source_below);
    if (refs->has_left) refs->left[i] = luma_sample(frame, x0 - 1, y0 + i, source_below);
  }
  if (refs->has_corner) refs->corner = luma_sample(frame, x0 - 1, y0 - 1, source_below);
}

static void gather_chroma(const frame_state *frame, const mb_record *mb, int plane_index,
                          ref_samples *refs) {
  const uint8_t *plane = plane_index ? frame->recon.cr : frame->recon.cb;
  int stride = frame->recon.chroma_stride;
  int x0 = 8 * mb->x;
  int y0 = 8 * mb->y;

  memset(refs, 0, sizeof(*refs));
  refs->has_top = mb->avail_b;
  refs->has_left = mb->avail_a;
  refs->has_corner = mb->avail_d;
  for (int i = 0; i < 8; i++) {
    if (refs->has_top) refs->top[i] = plane[(y0 - 1) * stride + x0 + i];
    if (refs->has_left) refs->left[i] = plane[(y0 + i) * stride + x0 - 1];
  }
  if (refs->has_corner) refs->corner = plane[(y0 - 1) * stride + x0 - 1];
}

static void source_block(const frame_state *frame, int x0, int y0, int size, int out[]) {
  const picture *source = &frame->source;

  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      out[size * y + x] = source->y[(y0 + y) * source->luma_stride + x0 + x];
}

static int sad(const int *a, const int *b, int count) {
  int sum = 0;

  for (int i = 0; i < count; i++) sum += abs(a[i] - b[i]);
  return sum;
}

/* coarse decision */

/* DC goes first so that it wins a tie. Its prediction averages 32 references and suffers least
   when the reconstructed neighbours replace the source ones in the fine decision. */
static const int mode16_order[4] = {2, 0, 1, 3};

/* The 8x8 sum is scaled by 3/2 because its left and internal references are source pixels,
   which the reconstruction of the fine decision never matches. */
static int size_choice(long best16, long sum8, int qp) {
  return 2 * best16 <= 3 * sum8 + 96 * lambda_of(qp);
}

static void coarse_decision(frame_state *frame, mb_record *mb) {
  int source[256];
  int pred[256];
  int best16 = INT_MAX;
  int sum8 = 0;
  ref_samples refs;
  ref_samples filtered;

  source_block(frame, 16 * mb->x, 16 * mb->y, 16, source);
  gather16(frame, mb, 1, &refs);
  for (int rank = 0; rank < 4; rank++) {
    int mode = mode16_order[rank];
    mb->sad16[mode] = -1;
    if (!intra16_available(mode, mb->avail_a, mb->avail_b, mb->avail_d)) continue;
    predict16(mode, &refs, pred);
    mb->sad16[mode] = sad(source, pred, 256);
    if (mb->sad16[mode] < best16) {
      best16 = mb->sad16[mode];
      mb->i16_mode = mode;
    }
  }

  mb->activity = 0;
  for (int block = 0; block < 4; block++) {
    int block_source[64];
    int best8 = INT_MAX;
    int sum = 0;
    int taken[9] = {0};

    source_block(frame, 16 * mb->x + 8 * (block & 1), 16 * mb->y + 8 * (block >> 1), 8,
                 block_source);
    gather8(frame, mb, block, 1, &refs);
    filter_ref8(&refs, &filtered);
    for (int mode = 0; mode < 9; mode++) {
      mb->sad8[block][mode] = -1;
      if (!intra8_available(mode, &refs)) continue;
      predict8(mode, &filtered, pred);
      mb->sad8[block][mode] = sad(block_source, pred, 64);
      if (mb->sad8[block][mode] < best8) best8 = mb->sad8[block][mode];
    }
    sum8 += best8;

    /* rank by sad, then by mode number */
    mb->cand_count[block] = 0;
    for (int rank = 0; rank < 4; rank++) {
      int chosen = -1;
      for (int mode = 0; mode < 9; mode++) {
        if (mb->sad8[block][mode] < 0 || taken[mode]) continue;
        if (chosen < 0 || mb->sad8[block][mode] < mb->sad8[block][chosen]) chosen = mode;
      }
      mb->cand_mode[block][rank] = chosen < 0 ? UNUSED_MODE : chosen;
      if (chosen < 0) continue;
      taken[chosen] = 1;
      mb->cand_count[block]++;
    }

    /* activity */
    for (int i = 0; i < 64; i++) sum += block_source[i];
    int mean = (sum + 32) >> 6;
    for (int i = 0; i < 64; i++) mb->activity += abs(block_source[i] - mean);
  }

  mb->i16 = size_choice(best16, sum8, frame->job->qp);
}

/* intra 16x16 luma */
static void hadamard4(int matrix[16]) {
  int temp[16];

  for (int row = 0; row < 4; row++) {
    const int *d = matrix + 4 * row;
    temp[4 * row + 0] = d[0] + d[1] + d[2] + d[3];
    temp[4 * row + 1] = d[0] + d[1] - d[2] - d[3];
    temp[4 * row + 2] = d[0] - d[1] - d[2] + d[3];
    temp[4 * row + 3] = d[0] - d[1] + d[2] - d[3];
  }
  for (int column = 0; column < 4; column++) {
    const int *d = temp + column;
    matrix[column] = d[0] + d[4] + d[8] + d[12];
    matrix[4 + column] = d[0] + d[4] - d[8] - d[12];
    matrix[8 + column] = d[0] - d[4] - d[8] + d[12];
    matrix[12 + column] = d[0] - d[4] + d[8] - d[12];
  }
}

static void luma16(frame_state *frame, mb_record *mb, int mode, int commit, int *satd_out) {
  int source[256];
  int pred[256];
  int coef[16][16];
  int dc[16];
  int levels[256];
  ref_samples refs;
  int qp = mb->qp;
  int any_ac = 0;

  source_block(frame, 16 * mb->x, 16 * mb->y, 16, source);
  gather16(frame, mb, 0, &refs);
  predict16(mode, &refs, pred);

  if (satd_out) {
    int total = 0;
    for (int block = 0; block < 4; block++) {
      int residual[64];
      for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++) {
          int index = 16 * (8 * (block >> 1) + y) + 8 * (block & 1) + x;
          residual[8 * y + x] = source[index] - pred[index];
        }
      total += satd8(residual);
    }
    *satd_out = total;
  }
  if (!commit) return;

  /* forward */
  for (int block = 0; block < 16; block++) {
    int residual[16];
    int x0 = block4_x(block);
    int y0 = block4_y(block);
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++)
        residual[4 * y + x] = source[16 * (y0 + y) + x0 + x] - pred[16 * (y0 + y) + x0 + x];
    forward4(residual, coef[block]);
    dc[4 * (y0 >> 2) + (x0 >> 2)] = coef[block][0];
  }
  hadamard4(dc);
  memset(levels, 0, sizeof(levels));
  for (int i = 0; i < 16; i++) levels[16 * i] = quant4(dc[zigzag4[i]] >> 1, qp, 0, 1);
  for (int block = 0; block < 16; block++)
    for (int k = 1; k < 16; k++) {
      levels[16 * block + k] = quant4(coef[block][zigzag4[k]], qp, zigzag4[k], 0);
      any_ac |= levels[16 * block + k] != 0;
    }
  for (int i = 0; i < 256; i++) mb->luma[i] = (int16_t)levels[i];
  mb->cbp_luma = any_ac ? 15 : 0;

  /* reconstruct */
  for (int i = 0; i < 16; i++) dc[zigzag4[i]] = levels[16 * i];
  hadamard4(dc);
  for (int block = 0; block < 16; block++) {
    int d[16];
    int x0 = block4_x(block);
    int y0 = block4_y(block);
    d[0] = dequant_luma_dc(dc[4 * (y0 >> 2) + (x0 >> 2)], qp);
    for (int k = 1; k < 16; k++)
      d[zigzag4[k]] = dequant4(levels[16 * block + k], qp, zigzag4[k]);
    inverse4(d);
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) {
        int index = 16 * (y0 + y) + x0 + x;
        frame->recon.y[(16 * mb->y + y0 + y) * frame->recon.luma_stride + 16 * mb->x + x0 + x] =
            (uint8_t)clip_pixel(pred[index] + d[4 * y + x]);
      }
  }
}

/* intra 8x8 luma */
static int predicted_mode8(const frame_state *frame, const mb_record *mb, int block) {
  const mb_record *left = NULL;
  const mb_record *above = NULL;
  int left_block;
  int above_block;

  if (block & 1) {
    left = mb;
    left_block = block - 1;
  } else {
    left = mb->avail_a ? mb - 1 : NULL;
    left_block = block + 1;
  }
  if (block >> 1) {
    above = mb;
    above_block = block - 2;
  } else {
    above = mb->avail_b ? mb - frame->job->width_mbs : NULL;
    above_block = block + 2;
  }
  if (!left || !above) return 2;

  int left_mode = left != mb && left->i16 ? 2 : left->mode8[left_block];
  int above_mode = above != mb && above->i16 ? 2 : above->mode8[above_block];
  return left_mode < above_mode ? left_mode : above_mode;
}

static void code_block8(frame_state *frame, mb_record *mb, int block, int mode,
                        const ref_samples *filtered) {
  int source[64];
  int pred[64];
  int residual[64];
  int coef[64];
  int d[64];
  int x0 = 16 * mb->x + 8 * (block & 1);
  int y0 = 16 * mb->y + 8 * (block >> 1);
  int any = 0;

  source_block(frame, x0, y0, 8, source);
  predict8(mode, filtered, pred);
  for (int i = 0; i < 64; i++) residual[i] = source[i] - pred[i];
  forward8(residual, coef);
  for (int k = 0; k < 64; k++) {
    int level = quant8(coef[zigzag8[k]], mb->qp, zigzag8[k]);
    mb->luma[64 * block + k] = (int16_t)level;
    d[zigzag8[k]] = dequant8(level, mb->qp, zigzag8[k]);
    any |= level != 0;
  }
  if (any) mb->cbp_luma |= 1 << block;
  inverse8(d);
  for (int y = 0; y < 8; y++)
    for (int x = 0; x < 8; x++)
      frame->recon.y[(y0 + y) * frame->recon.luma_stride + x0 + x] =
          (uint8_t)clip_pixel(pred[8 * y + x] + d[8 * y + x]);
}

static void luma8(frame_state *frame, mb_record *mb) {
  int lambda = lambda_of(mb->qp);

  mb->cbp_luma = 0;
  for (int block = 0; block < 4; block++) {
    int source[64];
    int pred[64];
    int residual[64];
    const int *modes = mb->cand_mode[block];
    int count = mb->cand_count[block];
    int best = -1;
    int best_cost = INT_MAX;
    ref_samples refs;
    ref_samples filtered;
    int predicted = predicted_mode8(frame, mb, block);

    source_block(frame, 16 * mb->x + 8 * (block & 1), 16 * mb->y + 8 * (block >> 1), 8, source);
    gather8(frame, mb, block, 0, &refs);
    filter_ref8(&refs, &filtered);

    for (int rank = 0; rank < 4; rank++) mb->cost[block][rank] = -1;
    for (int rank = 0; rank < count; rank++) {
      predict8(modes[rank], &filtered, pred);
      for (int i = 0; i < 64; i++) residual[i] = source[i] - pred[i];
      int cost = satd8(residual) + lambda * (modes[rank] == predicted ? 1 : 4);
      mb->cost[block][rank] = cost;
      if (cost < best_cost) {
        best_cost = cost;
        best = modes[rank];
      }
    }

    mb->mode8[block] = best;
    mb->prev_flag[block] = best == predicted;
    mb->rem_mode[block] = best == predicted ? 0 : best < predicted ? best : best - 1;
    code_block8(frame, mb, block, best, &filtered);
  }
}

/* chroma */
static void chroma(frame_state *frame, mb_record *mb) {
  int source[2][64];
  int pred[2][64];
  ref_samples refs[2];
  int best = INT_MAX;
  int qpc = chroma_qp(mb->qp, frame->job->chroma_offset);
  int any_dc = 0;
  int any_ac = 0;

  for (int plane = 0; plane < 2; plane++) {
    const uint8_t *samples = plane ? frame->source.cr : frame->source.cb;
    int stride = frame->source.chroma_stride;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++)
        source[plane][8 * y + x] = samples[(8 * mb->y + y) * stride + 8 * mb->x + x];
    gather_chroma(frame, mb, plane, &refs[plane]);
  }

  for (int mode = 0; mode < 4; mode++) {
    int cost = 0;
    if (!chroma_available(mode, mb->avail_a, mb->avail_b, mb->avail_d)) continue;
    for (int plane = 0; plane < 2; plane++) {
      predict_chroma(mode, &refs[plane], pred[plane]);
      cost += sad(source[plane], pred[plane], 64);
    }
    if (cost < best) {
      best = cost;
      mb->chroma_mode = mode;
    }
  }

  for (int plane = 0; plane < 2; plane++) {
    int coef[4][16];
    int dc[4];
    int16_t *levels = mb->chroma + 64 * plane;
    uint8_t *out = plane ? frame->recon.cr : frame->recon.cb;
    int stride = frame->recon.chroma_stride;

    predict_chroma(mb->chroma_mode, &refs[plane], pred[plane]);
    for (int block = 0; block < 4; block++) {
      int residual[16];
      int x0 = 4 * (block & 1);
      int y0 = 4 * (block >> 1);
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++)
          residual[4 * y + x] =
              source[plane][8 * (y0 + y) + x0 + x] - pred[plane][8 * (y0 + y) + x0 + x];
      forward4(residual, coef[block]);
      for (int k = 1; k < 16; k++) {
        levels[16 * block + k] = (int16_t)quant4(coef[block][zigzag4[k]], qpc, zigzag4[k], 0);
        any_ac |= levels[16 * block + k] != 0;
      }
    }

    /* 2x2 dc */
    dc[0] = coef[0][0] + coef[1][0] + coef[2][0] + coef[3][0];
    dc[1] = coef[0][0] - coef[1][0] + coef[2][0] - coef[3][0];
    dc[2] = coef[0][0] + coef[1][0] - coef[2][0] - coef[3][0];
    dc[3] = coef[0][0] - coef[1][0] - coef[2][0] + coef[3][0];
    for (int block = 0; block < 4; block++) {
      levels[16 * block] = (int16_t)quant4(dc[block], qpc, 0, 1);
      any_dc |= levels[16 * block] != 0;
    }

    /* reconstruct */
    int c0 = levels[0], c1 = levels[16], c2 = levels[32], c3 = levels[48];
    dc[0] = c0 + c1 + c2 + c3;
    dc[1] = c0 - c1 + c2 - c3;
    dc[2] = c0 + c1 - c2 - c3;
    dc[3] = c0 - c1 - c2 + c3;
    for (int block = 0; block < 4; block++) {
      int d[16];
      int x0 = 4 * (block & 1);
      int y0 = 4 * (block >> 1);
      d[0] = dequant_chroma_dc(dc[block], qpc);
      for (int k = 1; k < 16; k++)
        d[zigzag4[k]] = dequant4(levels[16 * block + k], qpc, zigzag4[k]);
      inverse4(d);
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++)
          out[(8 * mb->y + y0 + y) * stride + 8 * mb->x + x0 + x] =
              (uint8_t)clip_pixel(pred[plane][8 * (y0 + y) + x0 + x] + d[4 * y + x]);
    }
  }
  mb->cbp_chroma = any_ac ? 2 : any_dc ? 1 : 0;
}

/* Full search on reconstructed neighbours, with any of the design's coarse-stage limits put back
   one at a time to measure what each of them costs. With no limit it is the exhaustive search. */
static int coarse_cost8(const int source[64], int mode, const ref_samples *filtered, int sad_cost,
                        int lambda, int predicted) {
  int pred[64];
  int residual[64];

  predict8(mode, filtered, pred);
  if (sad_cost) return sad(source, pred, 64);
  for (int i = 0; i < 64; i++) residual[i] = source[i] - pred[i];
  return satd8(residual) + lambda * (mode == predicted ? 1 : 4);
}

static void search_luma(frame_state *frame, mb_record *mb, unsigned limits) {
  int lambda = lambda_of(mb->qp);
  int sad_cost = (limits & LIMIT_SAD) != 0;
  int coarse16[4];
  int fine16[4];
  int mode_coarse = -1;
  int mode_fine = -1;
  int sum_coarse8 = 0;
  int sum_fine8 = 0;
  int source[256];
  int pred[256];
  ref_samples refs;

  /* intra 16x16 */
  source_block(frame, 16 * mb->x, 16 * mb->y, 16, source);
  gather16(frame, mb, (limits & LIMIT_SOURCE) != 0, &refs);
  for (int rank = 0; rank < 4; rank++) {
    int mode = mode16_order[rank];
    if (!intra16_available(mode, mb->avail_a, mb->avail_b, mb->avail_d)) continue;
    luma16(frame, mb, mode, 0, &fine16[mode]);
    fine16[mode] += lambda;
    if (sad_cost) {
      predict16(mode, &refs, pred);
      coarse16[mode] = sad(source, pred, 256);
    } else if (limits & LIMIT_SOURCE) {
      int residual[64];
      predict16(mode, &refs, pred);
      coarse16[mode] = lambda;
      for (int block = 0; block < 4; block++) {
        for (int y = 0; y < 8; y++)
          for (int x = 0; x < 8; x++) {
            int index = 16 * (8 * (block >> 1) + y) + 8 * (block & 1) + x;
            residual[8 * y + x] = source[index] - pred[index];
          }
        coarse16[mode] += satd8(residual);
      }
    } else {
      coarse16[mode] = fine16[mode];
    }
    if (mode_coarse < 0 || coarse16[mode] < coarse16[mode_coarse]) mode_coarse = mode;
  }
  for (int mode = 0; mode < 4; mode++)
    if (intra16_available(mode, mb->avail_a, mb->avail_b, mb->avail_d) &&
        (mode_fine < 0 || fine16[mode] < fine16[mode_fine]))
      mode_fine = mode;
  int mode16 = (limits & LIMIT_MODE16) ? mode_coarse : mode_fine;

  /* intra 8x8, reconstructed block by block */
  mb->cbp_luma = 0;
  for (int block = 0; block < 4; block++) {
    int block_source[64];
    int residual[64];
    int coarse[9];
    int order[9];
    int count = 0;
    int best = -1;
    int best_cost = INT_MAX;
    int min_coarse = INT_MAX;
    ref_samples exact;
    ref_samples exact_filtered;
    ref_samples ranked;
    ref_samples ranked_filtered;
    int predicted = predicted_mode8(frame, mb, block);

    source_block(frame, 16 * mb->x + 8 * (block & 1), 16 * mb->y + 8 * (block >> 1), 8,
                 block_source);
    gather8(frame, mb, block, 0, &exact);
    filter_ref8(&exact, &exact_filtered);
    gather8(frame, mb, block, (limits & LIMIT_SOURCE) != 0, &ranked);
    filter_ref8(&ranked, &ranked_filtered);

    for (int mode = 0; mode < 9; mode++) {
      coarse[mode] = -1;
      if (!intra8_available(mode, &exact)) continue;
      coarse[mode] =
          coarse_cost8(block_source, mode, &ranked_filtered, sad_cost, lambda, predicted);
      if (coarse[mode] < min_coarse) min_coarse = coarse[mode];
      order[count++] = mode;
    }
    sum_coarse8 += min_coarse;

    /* rank by coarse cost, then by mode number */
    if (limits & LIMIT_FOUR) {
      for (int i = 1; i < count; i++)
        for (int j = i; j > 0 && coarse[order[j]] < coarse[order[j - 1]]; j--) {
          int swap = order[j];
          order[j] = order[j - 1];
          order[j - 1] = swap;
        }
      if (count > 4) count = 4;
    }

    for (int rank = 0; rank < count; rank++) {
      int block_pred[64];
      predict8(order[rank], &exact_filtered, block_pred);
      for (int i = 0; i < 64; i++) residual[i] = block_source[i] - block_pred[i];
      int cost = satd8(residual) + lambda * (order[rank] == predicted ? 1 : 4);
      if (cost < best_cost) {
        best_cost = cost;
        best = order[rank];
      }
    }
    sum_fine8 += best_cost;

    mb->mode8[block] = best;
    mb->prev_flag[block] = best == predicted;
    mb->rem_mode[block] = best == predicted ? 0 : best < predicted ? best : best - 1;
    code_block8(frame, mb, block, best, &exact_filtered);
  }

  /* block size */
  if ((limits & LIMIT_SIZE) && sad_cost)
    mb->i16 = size_choice(coarse16[mode_coarse], sum_coarse8, frame->job->qp);
  else if (limits & LIMIT_SIZE)
    mb->i16 = coarse16[mode_coarse] <= sum_coarse8;
  else
    mb->i16 = fine16[mode16] <= sum_fine8;

  if (mb->i16) {
    mb->i16_mode = mode16;
    for (int block = 0; block < 4; block++) {
      mb->mode8[block] = UNUSED_MODE;
      mb->prev_flag[block] = 0;
      mb->rem_mode[block] = 0;
    }
    luma16(frame, mb, mode16, 1, NULL);
  }
}

/* reduced form of the byte cap */
static void reduced_macroblock(frame_state *frame, mb_record *mb) {
  int pred[256];
  ref_samples refs;

  mb->qp = 51;
  mb->i16 = 1;
  mb->i16_mode = 2;
  mb->chroma_mode = 0;
  mb->cbp_luma = 0;
  mb->cbp_chroma = 0;

  gather16(frame, mb, 0, &refs);
  predict16(2, &refs, pred);
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++)
      frame->recon.y[(16 * mb->y + y) * frame->recon.luma_stride + 16 * mb->x + x] =
          (uint8_t)pred[16 * y + x];

  for (int plane = 0; plane < 2; plane++) {
    uint8_t *out = plane ? frame->recon.cr : frame->recon.cb;
    int stride = frame->recon.chroma_stride;
    gather_chroma(frame, mb, plane, &refs);
    predict_chroma(0, &refs, pred);
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++)
        out[(8 * mb->y + y) * stride + 8 * mb->x + x] = (uint8_t)pred[8 * y + x];
  }
}

void encode_macroblock(frame_state *frame, mb_record *mb) {
  memset(mb->luma, 0, sizeof(mb->luma));
  memset(mb->chroma, 0, sizeof(mb->chroma));
  coarse_decision(frame, mb);

  /* A reduced macroblock still asks rate control for its qp, so that the activity average runs
     on as if it were coded in full. The answer is then replaced by 51. */
  mb->qp = rc_macroblock_qp(frame->rc, mb->addr, mb->activity);

  for (int block = 0; block < 4; block++) {
    mb->prev_flag[block] = 0;
    mb->rem_mode[block] = 0;
    mb->mode8[block] = UNUSED_MODE;
    for (int rank = 0; rank < 4; rank++) mb->cost[block][rank] = -1;
  }

  if (mb->reduced && mb->qp >= 0) {
    reduced_macroblock(frame, mb);
    return;
  }

  if (frame->job->exhaustive) {
    search_luma(frame, mb, frame->job->limits);
  } else if (mb->i16) {
    luma16(frame, mb, mb->i16_mode, 1, NULL);
  } else {
    luma8(frame, mb);
  }
  chroma(frame, mb);
}
