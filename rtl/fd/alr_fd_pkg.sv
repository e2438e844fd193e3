package alr_fd_pkg;
  import alr_pkg::*;

  localparam int unsigned COST_W = 20;
  localparam int unsigned LAMBDA_W = 7;

  // lambda(QP) of the fine decision
  // verilog_format: off
  localparam logic [LAMBDA_W-1:0] LAMBDA_TABLE[52] = '{
      7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1, 7'd1,
      7'd1, 7'd1, 7'd1, 7'd1, 7'd2, 7'd2, 7'd2, 7'd2, 7'd3, 7'd3, 7'd3, 7'd4, 7'd4,
      7'd5, 7'd5, 7'd6, 7'd7, 7'd7, 7'd8, 7'd9, 7'd10, 7'd12, 7'd13, 7'd15, 7'd17, 7'd19,
      7'd21, 7'd23, 7'd26, 7'd30, 7'd33, 7'd37, 7'd42, 7'd47, 7'd53, 7'd59, 7'd66, 7'd74, 7'd83
  };
  // verilog_format: on

  localparam int unsigned REF_COUNT = 25;

  // loop capacity: macroblocks held by the intake and blocks between setup and decision
  localparam int unsigned ENTRIES = 3;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_W = 1;
  localparam int unsigned LAMBDA_BITS_W = 9;

  // filtered reference line, p'[-1, 7] up to p'[-1, -1], then along the top to p'[15, -1]
  typedef struct packed {
    logic [REF_COUNT-1:0][PIX_W-1:0] line;
    logic [REF_COUNT-1:0][PIX_W-1:0] tap3;
    logic [REF_COUNT-2:0][PIX_W-1:0] tap2;
    logic [PIX_W-1:0]                dc;
  } ref8_t;

  // reference samples read for one block or one 16x16 macroblock
  typedef struct packed {
    logic [15:0][PIX_W-1:0] left;
    logic [15:0][PIX_W-1:0] top;
    logic [PIX_W-1:0]       corner;
    logic                   left_avail;
    logic                   top_avail;
    logic                   corner_avail;
  } raw_ref_t;

endpackage
