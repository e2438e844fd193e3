package alr_rec_pkg;
  import alr_pkg::*;

  localparam int unsigned RUN_ID_W = 5;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned DEQ_W = 18;
  localparam int unsigned INV_W = 26;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef coef_t [7:0][7:0] blk_coef_t;

  // quantizer constants of one qp
  typedef struct packed {
    logic [2:0] rem;
    logic [3:0] per;
  } qp_split_t;

  function automatic qp_split_t qp_split(input logic [QP_W-1:0] qp);
    qp_split_t split;
    split.per = '0;
    split.rem = '0;
    for (int step = 1; step <= 8; step++) begin
      if (32'(qp) >= 6 * step) begin
        split.per = 4'(step);
      end
    end
    split.rem = 3'(qp - QP_W'(6 * split.per));
    return split;
  endfunction

  // forward multipliers, rows by qp % 6
  localparam logic [14:0] MF4_TABLE[6][3] = '{
      '{15'd13107, 15'd5243, 15'd8066},
      '{15'd11916, 15'd4660, 15'd7490},
      '{15'd10082, 15'd4194, 15'd6554},
      '{15'd9362, 15'd3647, 15'd5825},
      '{15'd8192, 15'd3355, 15'd5243},
      '{15'd7282, 15'd2893, 15'd4559}
  };

  localparam logic [14:0] MF8_TABLE[6][6] = '{
      '{15'd13107, 15'd11428, 15'd20972, 15'd12222, 15'd16777, 15'd15481},
      '{15'd11916, 15'd10826, 15'd19174, 15'd11058, 15'd14980, 15'd14290},
      '{15'd10082, 15'd8943, 15'd15978, 15'd9675, 15'd12710, 15'd11985},
      '{15'd9362, 15'd8228, 15'd14913, 15'd8931, 15'd11984, 15'd11259},
      '{15'd8192, 15'd7346, 15'd13159, 15'd7740, 15'd10486, 15'd9777},
      '{15'd7282, 15'd6428, 15'd11570, 15'd6830, 15'd9118, 15'd8640}
  };

  // dequantization normAdjust values, flat weights of 16 are applied as a shift
  localparam logic [5:0] V4_TABLE[6][3] = '{
      '{6'd10, 6'd16, 6'd13},
      '{6'd11, 6'd18, 6'd14},
      '{6'd13, 6'd20, 6'd16},
      '{6'd14, 6'd23, 6'd18},
      '{6'd16, 6'd25, 6'd20},
      '{6'd18, 6'd29, 6'd23}
  };

  localparam logic [5:0] V8_TABLE[6][6] = '{
      '{6'd20, 6'd18, 6'd32, 6'd19, 6'd25, 6'd24},
      '{6'd22, 6'd19, 6'd35, 6'd21, 6'd28, 6'd26},
      '{6'd26, 6'd23, 6'd42, 6'd24, 6'd33, 6'd31},
      '{6'd28, 6'd25, 6'd45, 6'd26, 6'd35, 6'd33},
      '{6'd32, 6'd28, 6'd51, 6'd30, 6'd40, 6'd38},
      '{6'd36, 6'd32, 6'd58, 6'd34, 6'd46, 6'd43}
  };

  // floor(2^q / 3) for q from 15 to 24
  localparam int unsigned Q_MIN = 15;
  localparam logic [22:0] THIRD_TABLE[10] = '{
      23'd10922,
      23'd21845,
      23'd43690,
      23'd87381,
      23'd174762,
      23'd349525,
      23'd699050,
      23'd1398101,
      23'd2796202,
      23'd5592405
  };

  // frame zig-zag scans as raster positions
  localparam int unsigned ZIGZAG4[16] = '{0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};

  // verilog_format: off
  localparam int unsigned ZIGZAG8[64] = '{
      0, 1, 8, 16, 9, 2, 3, 10, 17, 24, 32, 25, 18, 11, 4, 5,
      12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6, 7, 14, 21, 28,
      35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
      58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63
  };
  // verilog_format: on

  // every 8x8 class falls in one 4x4 class, so one table of six serves both sizes
  localparam int unsigned CLASS4_OF8[6] = '{0, 1, 0, 2, 0, 2};

  function automatic int unsigned class8(input int unsigned row, input int unsigned col);
    if ((row % 4 == 0) && (col % 4 == 0)) return 0;
    if ((row % 2 == 1) && (col % 2 == 1)) return 1;
    if ((row % 4 == 2) && (col % 4 == 2)) return 2;
    if (((row % 4 == 0) && (col % 2 == 1)) || ((row % 2 == 1) && (col % 4 == 0))) return 3;
    if (((row % 4 == 0) && (col % 4 == 2)) || ((row % 4 == 2) && (col % 4 == 0))) return 4;
    return 5;
  endfunction

  // results that have left the pipeline and wait for their decision or the coefficient writer
  localparam int unsigned OUT_ENTRIES = 6;
  localparam int unsigned ENTRY_W = $clog2(OUT_ENTRIES);

  typedef struct packed {
    logic [RUN_ID_W-1:0]            id;
    logic                           final_run;
    logic [1:0]                     cand;
    logic [alr_loop_pkg::TAG_W-1:0] tag;
    logic [1:0]                     blk;
    logic                           i16;
    logic [I8_MODE_W-1:0]           mode;
    logic [COEF_SLOT_W-1:0]         slot;
    nbr_wr_req_t                    nbr;
  } out_meta_t;

  // second-pass order of the Intra 16x16 quadrants, the right column first
  localparam logic [1:0] QUAD_ORDER[4] = '{2'd1, 2'd3, 2'd0, 2'd2};

endpackage
