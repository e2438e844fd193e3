package alr_cabac_hpc_pkg;

  import alr_pkg::*;

  localparam int unsigned GROUP = REG_LANES;
  localparam int unsigned WINDOW = 12;
  localparam int unsigned WINDOW_W = $clog2(WINDOW + 1);
  localparam int unsigned PSTATE_W = 6;
  localparam int unsigned PSTATE_MAX = 62;
  localparam int unsigned IRANGE_W = 9;
  localparam int unsigned RENORM_W = 3;
  localparam logic [IRANGE_W-1:0] IRANGE_INIT = IRANGE_W'(510);

  // init walk, one (m, n) table row per cycle
  localparam int unsigned INIT_ROW_CONTEXTS = 32;
  localparam int unsigned INIT_STEPS = (CTX_COUNT + INIT_ROW_CONTEXTS - 1) / INIT_ROW_CONTEXTS;
  localparam int unsigned INIT_STEP_W = $clog2(INIT_STEPS);

  // verilog_format: off
  // rangeTabLPS by pStateIdx and qCodIRangeIdx, Table 9-44 of the standard
  localparam logic [7:0] RANGE_TAB_LPS[64][4] = '{
      '{128, 176, 208, 240}, '{128, 167, 197, 227}, '{128, 158, 187, 216}, '{123, 150, 178, 205},
      '{116, 142, 169, 195}, '{111, 135, 160, 185}, '{105, 128, 152, 175}, '{100, 122, 144, 166},
      '{95, 116, 137, 158}, '{90, 110, 130, 150}, '{85, 104, 123, 142}, '{81, 99, 117, 135},
      '{77, 94, 111, 128}, '{73, 89, 105, 122}, '{69, 85, 100, 116}, '{66, 80, 95, 110},
      '{62, 76, 90, 104}, '{59, 72, 86, 99}, '{56, 69, 81, 94}, '{53, 65, 77, 89},
      '{51, 62, 73, 85}, '{48, 59, 69, 80}, '{46, 56, 66, 76}, '{43, 53, 63, 72},
      '{41, 50, 59, 69}, '{39, 48, 56, 65}, '{37, 45, 54, 62}, '{35, 43, 51, 59},
      '{33, 41, 48, 56}, '{32, 39, 46, 53}, '{30, 37, 43, 50}, '{29, 35, 41, 48},
      '{27, 33, 39, 45}, '{26, 31, 37, 43}, '{24, 30, 35, 41}, '{23, 28, 33, 39},
      '{22, 27, 32, 37}, '{21, 26, 30, 35}, '{20, 24, 29, 33}, '{19, 23, 27, 31},
      '{18, 22, 26, 30}, '{17, 21, 25, 28}, '{16, 20, 23, 27}, '{15, 19, 22, 25},
      '{14, 18, 21, 24}, '{14, 17, 20, 23}, '{13, 16, 19, 22}, '{12, 15, 18, 21},
      '{12, 14, 17, 20}, '{11, 14, 16, 19}, '{11, 13, 15, 18}, '{10, 12, 15, 17},
      '{10, 12, 14, 16}, '{9, 11, 13, 15}, '{9, 11, 12, 14}, '{8, 10, 12, 14},
      '{8, 9, 11, 13}, '{7, 9, 11, 12}, '{7, 9, 10, 12}, '{7, 8, 10, 11},
      '{6, 8, 9, 11}, '{6, 7, 9, 10}, '{6, 7, 8, 9}, '{2, 2, 2, 2}
  };

  // transIdxLPS, Table 9-45 of the standard
  localparam logic [PSTATE_W-1:0] TRANS_IDX_LPS[64] = '{
      0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12,
      13, 13, 15, 15, 16, 16, 18, 18, 19, 19, 21, 21, 22, 22, 23, 24,
      24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33,
      33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63
  };
  // verilog_format: on

  typedef logic [63:0][3:0][7:0] lps_norm_table_t;
  typedef logic [63:0][3:0][RENORM_W-1:0] lps_shift_table_t;

  function automatic logic [RENORM_W-1:0] prenorm_shift(logic [7:0] value);
    logic [RENORM_W-1:0] shift;
    shift = RENORM_W'(7);
    for (int bit_index = 1; bit_index < 8; bit_index++) begin
      if (value[bit_index]) begin
        shift = RENORM_W'(8 - bit_index);
      end
    end
    return shift;
  endfunction

  function automatic lps_shift_table_t make_shift_table();
    lps_shift_table_t table_out;
    for (int state = 0; state < 64; state++) begin
      for (int quarter = 0; quarter < 4; quarter++) begin
        table_out[state][quarter] = prenorm_shift(RANGE_TAB_LPS[state][quarter]);
      end
    end
    return table_out;
  endfunction

  function automatic lps_norm_table_t make_norm_table();
    lps_norm_table_t table_out;
    for (int state = 0; state < 64; state++) begin
      for (int quarter = 0; quarter < 4; quarter++) begin
        table_out[state][quarter] =
            8'(RANGE_TAB_LPS[state][quarter] << prenorm_shift(RANGE_TAB_LPS[state][quarter]));
      end
    end
    return table_out;
  endfunction

  // pre-normalized candidates, bit 8 of each normalized value dropped
  localparam lps_shift_table_t LPS_SHIFT = make_shift_table();
  localparam lps_norm_table_t RANGE_LPS_NORM = make_norm_table();

  typedef enum logic {
    KIND_REGULAR   = 1'b0,
    KIND_TERMINATE = 1'b1
  } hpc_kind_e;

  // carried from input to result untouched
  typedef struct packed {
    logic [BYP_COUNT_W-1:0] bypass_count;
    logic                   mb_end;
  } hpc_tag_t;

  // what selects the probability model of a bin
  typedef struct packed {
    hpc_kind_e        kind;
    logic [CTX_W-1:0] ctx;
  } hpc_coding_t;

  typedef struct packed {
    hpc_coding_t coding;
    logic        bin;
    hpc_tag_t    tag;
  } hpc_bin_t;

  typedef struct packed {
    logic                mps;
    logic [PSTATE_W-1:0] state;
  } hpc_ctx_t;

  // rangeTabLPS of one bin for each quarter, and the same values shifted up to bit 8
  typedef struct packed {
    logic [3:0][7:0]          range_lps;
    logic [3:0][7:0]          range_lps_norm;
    logic [3:0][RENORM_W-1:0] lps_shift;
  } hpc_candidates_t;

  // one bin of a group, as stage 1 hands it to stage 2
  typedef struct packed {
    hpc_kind_e       kind;
    logic            bin;
    hpc_tag_t        tag;
    logic            lps;
    hpc_candidates_t candidates;
  } hpc_lane_t;

  typedef struct packed {
    logic [GROUP-1:0]      last;
    logic [GROUP-1:0]      path;
    hpc_lane_t [GROUP-1:0] lanes;
  } hpc_group_t;

  // one coded bin towards the low update
  typedef struct packed {
    hpc_kind_e           kind;
    logic                bin;
    hpc_tag_t            tag;
    logic                lps;
    logic [IRANGE_W-1:0] range;
    logic [IRANGE_W-1:0] range_next;
    logic [RENORM_W-1:0] shift;
  } hpc_result_t;

  // transIdxMPS and transIdxLPS with the MPS swap at state 0
  function automatic hpc_ctx_t next_ctx(hpc_ctx_t ctx, logic bin);
    hpc_ctx_t result;
    result = ctx;
    if (bin != ctx.mps) begin
      result.state = TRANS_IDX_LPS[ctx.state];
      if (ctx.state == '0) begin
        result.mps = !ctx.mps;
      end
    end else if (ctx.state < PSTATE_W'(PSTATE_MAX)) begin
      result.state = ctx.state + 1'b1;
    end
    return result;
  endfunction

  function automatic logic same_context(hpc_coding_t first, hpc_coding_t second);
    return (first.kind == KIND_REGULAR) && (first == second);
  endfunction

  // rLPS of every quarter for a regular bin, or 2 for a terminate bin
  function automatic hpc_candidates_t lps_candidates(logic [PSTATE_W-1:0] state, hpc_kind_e kind);
    hpc_candidates_t result;
    for (int quarter = 0; quarter < 4; quarter++) begin
      if (kind == KIND_TERMINATE) begin
        result.range_lps[quarter]      = 8'd2;
        result.range_lps_norm[quarter] = 8'd0;
        result.lps_shift[quarter]      = RENORM_W'(7);
      end else begin
        result.range_lps[quarter]      = RANGE_TAB_LPS[state][quarter];
        result.range_lps_norm[quarter] = RANGE_LPS_NORM[state][quarter];
        result.lps_shift[quarter]      = LPS_SHIFT[state][quarter];
      end
    end
    return result;
  endfunction

endpackage
