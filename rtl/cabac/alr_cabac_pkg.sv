package alr_cabac_pkg;

  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;

  // the longest slice has fewer than 2**OUTSTANDING_W - 8 renormalization events
  localparam int unsigned OUTSTANDING_W = 33;

  // outstanding run from which alr_se waits for every verdict, far enough below MB_RUN_SAFE for
  // the bins between alr_se and the emit stage
  localparam int unsigned RUN_LONG = 8192;
  localparam int unsigned LOW_W = 10;
  localparam int unsigned SEG_SLOTS = GROUP;
  localparam int unsigned SEG_RUNS = SEG_SLOTS + 1;
  localparam int unsigned SEG_BYPASS = 8;
  localparam int unsigned SEG_BYPASS_W = $clog2(SEG_BYPASS + 1);
  localparam int unsigned BYP_BUFFER = 2 * SEG_BYPASS;
  localparam int unsigned BYP_BUFFER_W = $clog2(BYP_BUFFER + 1);
  localparam int unsigned SEG_BINS_W = $clog2(SEG_SLOTS + SEG_BYPASS + 1);

  // bins of a chunk, which can hold two segments
  localparam int unsigned CHUNK_BINS_W = $clog2(2 * (SEG_SLOTS + SEG_BYPASS) + 1);

  // a terminate bin of value 1 takes 7 shifts and the flush 2 more
  localparam int unsigned FLUSH_SHIFT = 2;
  localparam int unsigned SLOT_SHIFT_W = 4;
  localparam int unsigned SHIFT_MAX = 3 * 6 + 7 + FLUSH_SHIFT + SEG_BYPASS;
  localparam int unsigned SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int unsigned WIDE_W = LOW_W + SHIFT_MAX + 1;
  localparam int unsigned CHUNK_W = WIDE_W - LOW_W;
  localparam int unsigned PRODUCT_W = IRANGE_W + SEG_BYPASS;
  localparam int unsigned TAIL_W = SHIFT_MAX + 1;
  localparam int unsigned TAIL_LEN_W = $clog2(TAIL_W + 1);
  localparam int unsigned CHUNK_BITS = 16;

  typedef enum logic [1:0] {
    SEG_BINS  = 2'd0,
    SEG_START = 2'd1,
    SEG_END   = 2'd2,
    SEG_PCM   = 2'd3
  } seg_kind_e;

  // coded bins of stage 2, or a slice token, in bin order
  typedef struct packed {
    seg_kind_e                   kind;
    logic [REG_LANE_CNT_W-1:0]   count;
    hpc_result_t [SEG_SLOTS-1:0] results;
    slice_info_t                 slice;
    logic [PIX_W-1:0]            pcm;
    logic                        pcm_last;
  } coded_t;

  // regular bins of one cycle, each with the bypass bins that follow it, and a leading run of
  // bypass bins left over from the cycle before
  typedef struct packed {
    seg_kind_e                             kind;
    logic [SEG_SLOTS-1:0]                  slot_valid;
    logic [SEG_SLOTS-1:0]                  lps;
    logic [SEG_SLOTS-1:0]                  flush;
    logic [SEG_SLOTS-1:0][IRANGE_W-1:0]    range;
    logic [SEG_SLOTS-1:0][IRANGE_W-1:0]    range_next;
    logic [SEG_SLOTS-1:0][RENORM_W-1:0]    shift;
    logic [IRANGE_W-1:0]                   lead_range;
    logic [SEG_RUNS-1:0][SEG_BYPASS_W-1:0] run_length;
    logic [SEG_RUNS-1:0][SEG_BYPASS-1:0]   run_bins;
    logic                                  mb_end;
    logic                                  stop;
    logic [SEG_BINS_W-1:0]                 bin_total;
    slice_info_t                           slice;
    logic [PIX_W-1:0]                      pcm;
    logic                                  pcm_last;
  } segment_t;

  // segment reduced to its addends and their positions
  typedef struct packed {
    seg_kind_e                          kind;
    logic [SEG_SLOTS-1:0][IRANGE_W-1:0] addend;
    logic [SEG_RUNS-1:0][SHIFT_W-1:0]   position;
    logic [SEG_RUNS-1:0][PRODUCT_W-1:0] run_value;
    logic [SHIFT_W-1:0]                 shift;
    logic                               mb_end;
    logic                               stop;
    logic [SEG_BINS_W-1:0]              bin_total;
    slice_info_t                        slice;
  } terms_t;

  // everything of a segment that travels beside the low update
  typedef struct packed {
    seg_kind_e               kind;
    logic [SHIFT_W-1:0]      shift;
    logic                    mb_end;
    logic                    stop;
    logic [CHUNK_BINS_W-1:0] bin_total;
    slice_info_t             slice;
  } seg_info_t;

  // sample byte of an I_PCM segment, beside the low update
  typedef struct packed {
    logic [PIX_W-1:0] pcm;
    logic             last;
  } pcm_info_t;

  typedef enum logic [1:0] {
    DESC_BITS  = 2'd0,
    DESC_START = 2'd1,
    DESC_END   = 2'd2
  } desc_kind_e;

  // pending bits at a macroblock end saturate here, so that the packer's tail cannot wrap
  localparam logic [31:0] PENDING_MAX = 32'hffff_fff8;

  // bits of one segment: lead bit, a run of its complement, then the tail, oldest bit first
  typedef struct packed {
    desc_kind_e               kind;
    logic                     lead_valid;
    logic                     lead_bit;
    logic [OUTSTANDING_W-1:0] run_length;
    logic [TAIL_W-1:0]        tail;
    logic [TAIL_LEN_W-1:0]    tail_length;
    logic                     mark;
    logic [31:0]              mark_pending;
    logic [31:0]              mark_bins;
    logic                     align;
    slice_info_t              slice;
  } desc_t;

endpackage
