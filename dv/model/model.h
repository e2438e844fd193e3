#ifndef ALR_MODEL_H
#define ALR_MODEL_H

#include <stddef.h>
#include <stdint.h>
#include <stdio.h>

#include "rc.h"

#define CTX_COUNT 460
#define LUMA_LEVELS 256
#define CHROMA_LEVELS 128
#define UNUSED_MODE 15
#define PCM_SAMPLES 384

/* macroblock size */
#define MB_LIMIT_BITS 3200
#define MB_LIMIT_SAFE 1600
#define MB_FINAL_LIMIT 16000
#define MB_RUN_SAFE 12800

/* coarse-stage limits that the search mode can put back one at a time */
#define LIMIT_SIZE 1u
#define LIMIT_FOUR 2u
#define LIMIT_MODE16 4u
#define LIMIT_SOURCE 8u
#define LIMIT_SAD 16u
#define LIMIT_ALL 31u

enum block_category {
  CAT_LUMA_DC = 0,
  CAT_LUMA_AC = 1,
  CAT_LUMA_4X4 = 2,
  CAT_CHROMA_DC = 3,
  CAT_CHROMA_AC = 4,
  CAT_LUMA_8X8 = 5
};

/* bitstream */
typedef struct {
  uint8_t *data;
  size_t capacity;
  size_t bits;
} bit_writer;

void bits_init(bit_writer *writer);
void bits_free(bit_writer *writer);
void bits_put(bit_writer *writer, uint32_t value, int count);
void bits_ue(bit_writer *writer, uint32_t value);
void bits_se(bit_writer *writer, int32_t value);
void bits_trailing(bit_writer *writer);
void bits_truncate(bit_writer *writer, size_t bits);
size_t bits_bytes(const bit_writer *writer);
size_t nal_size(const uint8_t *rbsp, size_t size);
size_t nal_write(FILE *out, int nal_unit_type, const uint8_t *rbsp, size_t size);

/* cabac */
typedef struct {
  uint8_t state[CTX_COUNT];
  uint8_t mps[CTX_COUNT];
  uint32_t low;
  uint32_t range;
  int first_bit;
  uint64_t outstanding;
  bit_writer *out;
  FILE *trace;
  uint64_t bins;
  uint64_t regular_bins;
  uint64_t bypass_bins;
  uint64_t put_bits;
} cabac_coder;

extern const int8_t cabac_init_i[CTX_COUNT][2];

void cabac_start(cabac_coder *coder, bit_writer *out, int slice_qp, FILE *trace);
void cabac_decision(cabac_coder *coder, int ctx, int bin);
void cabac_bypass(cabac_coder *coder, int bin);
void cabac_terminate(cabac_coder *coder, int bin);
void cabac_pcm(cabac_coder *coder, const uint8_t samples[PCM_SAMPLES]);
uint64_t cabac_bit_count(const cabac_coder *coder);

/* job and macroblock state */
typedef struct {
  int width;
  int height;
  int width_mbs;
  int height_mbs;
  int frame_mbs;
  int qp;
  int rc_enable;
  uint32_t target_bits;
  int qp_min;
  int qp_max;
  int aq_strength;
  int slice_mbs;
  int chroma_offset;
  int deblock_disable;
  int level;
  int idr_pic_id;
  uint32_t byte_cap;
  int zero_words;
  int exhaustive;
  unsigned limits;
} job_config;

typedef struct {
  int addr;
  int x;
  int y;
  int slice;
  int first_in_slice;
  int last_in_slice;
  int reduced;
  int pcm;
  int avail_a;
  int avail_b;
  int avail_c;
  int avail_d;

  /* coarse decision */
  int sad16[4];
  int sad8[4][9];
  int i16;
  int i16_mode;
  int cand_count[4];
  int cand_mode[4][4];
  int activity;

  /* fine decision and syntax */
  int cost[4][4];
  int mode8[4];
  int prev_flag[4];
  int rem_mode[4];
  int chroma_mode;
  int qp;
  int qp_syntax;
  int qp_delta;
  int cbp_luma;
  int cbp_chroma;
  int dc_cbf;
  int ac_cbf[16];
  int chroma_dc_cbf[2];
  int chroma_ac_cbf[2][4];
  int16_t luma[LUMA_LEVELS];
  int16_t chroma[CHROMA_LEVELS];
  long bits;

  /* macroblock size */
  long weight;
  long decided_bits;
  long decided_final;
} mb_record;

typedef struct {
  int luma_stride;
  int luma_rows;
  int chroma_stride;
  int chroma_rows;
  uint8_t *y;
  uint8_t *cb;
  uint8_t *cr;
} picture;

typedef struct {
  const job_config *job;
  picture source;
  picture recon;
  mb_record *mbs;
  rate_control *rc;
} frame_state;

/* transforms and quantization */
extern const uint8_t zigzag4[16];
extern const uint8_t zigzag8[64];

int chroma_qp(int qp, int offset);
int lambda_of(int qp);
void forward4(const int residual[16], int coef[16]);
void forward8(const int residual[64], int coef[64]);
void inverse4(int block[16]);
void inverse8(int block[64]);
int quant4(int coef, int qp, int position, int dc);
int quant8(int coef, int qp, int position);
int dequant4(int level, int qp, int position);
int dequant8(int level, int qp, int position);
int dequant_luma_dc(int value, int qp);
int dequant_chroma_dc(int value, int qp);
int satd8(const int residual[64]);

/* prediction */
typedef struct {
  int top[16];
  int left[16];
  int corner;
  int has_top;
  int has_topright;
  int has_left;
  int has_corner;
} ref_samples;

void filter_ref8(const ref_samples *in, ref_samples *out);
int intra8_available(int mode, const ref_samples *refs);
void predict8(int mode, const ref_samples *filtered, int pred[64]);
int intra16_available(int mode, int avail_a, int avail_b, int avail_d);
void predict16(int mode, const ref_samples *refs, int pred[256]);
int chroma_available(int mode, int avail_a, int avail_b, int avail_d);
void predict_chroma(int mode, const ref_samples *refs, int pred[64]);

/* macroblock coding */
void encode_macroblock(frame_state *frame, mb_record *mb);
void code_macroblock(cabac_coder *coder, const frame_state *frame, mb_record *mb);
void code_pcm_macroblock(cabac_coder *coder, const frame_state *frame, const mb_record *mb);

#endif
