package fv_onebin_pkg;

  import alr_pkg::*;

  // the longest slice has fewer than 2**OUTSTANDING_W - 8 renormalisation events
  localparam int unsigned OUTSTANDING_W = 33;
  localparam int unsigned EVENTS_MAX = 7;
  localparam int unsigned TAIL_MAX = 6;
  localparam int unsigned RANGE_W = 9;
  localparam int unsigned LOW_W = 10;
  localparam int unsigned STATE_W = 6;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned CHUNK_BITS = 16;
  localparam int unsigned INIT_ROWS = 15;
  localparam int unsigned INIT_ROW_W = 4;
  localparam int unsigned INIT_ROW_CONTEXTS = 32;

  typedef enum logic [2:0] {
    OP_INIT   = 3'd0,
    OP_BIN    = 3'd1,
    OP_TERM   = 3'd2,
    OP_FLUSH  = 3'd3,
    OP_BYPASS = 3'd4,
    OP_END    = 3'd5
  } op_kind_e;

  // one coder step as issued by the sequencer
  typedef struct packed {
    op_kind_e         kind;
    logic             bin;
    logic [CTX_W-1:0] ctx;
    logic             mb_last;
    slice_info_t      slice;
  } op_t;

  typedef struct packed {
    logic               mps;
    logic [STATE_W-1:0] state;
  } ctx_state_t;

  // coder step with its pre-normalised lps candidates
  typedef struct packed {
    op_kind_e                kind;
    logic                    bin;
    logic                    lps;
    logic [3:0][7:0]         range_lps;
    logic [3:0][RANGE_W-1:0] range_lps_norm;
    logic [3:0][SHIFT_W-1:0] lps_shift;
    logic                    mb_last;
    slice_info_t             slice;
  } arith_op_t;

  typedef enum logic [1:0] {
    DESC_BITS  = 2'd0,
    DESC_START = 2'd1,
    DESC_END   = 2'd2
  } desc_kind_e;

  // bits of one coder step: lead bit, run of its complement, then the tail
  typedef struct packed {
    desc_kind_e               kind;
    logic                     lead_valid;
    logic                     lead_bit;
    logic [OUTSTANDING_W-1:0] run_length;
    logic [2:0]               tail_length;
    logic [TAIL_MAX-1:0]      tail;
    slice_info_t              slice;
  } desc_t;

endpackage
