package alr_se_pkg;

  import alr_pkg::*;

  // block vector and level list
  localparam int unsigned BLOCK_COEFS = 64;
  localparam int unsigned POS_W = 6;
  localparam int unsigned MAG_W = 15;
  localparam int unsigned PREFIX_W = 4;
  localparam int unsigned PREFIX_MAX = 14;
  localparam int unsigned BIN_POS_W = 10;
  localparam int unsigned SUFFIX_Q_W = 4;
  localparam int unsigned GROUP_WORDS = 8;

  // generator chunk
  localparam int unsigned GEN_LANES = 8;
  localparam int unsigned GEN_CNT_W = 4;
  localparam int unsigned GEN_BYP = 40;
  localparam int unsigned GEN_BYP_CNT_W = 6;
  localparam int unsigned HDR_ELEMENTS = 10;
  localparam int unsigned HDR_ELEM_BINS = 7;
  localparam int unsigned HDR_CHUNKS = 5;
  localparam int unsigned HDR_CHUNK_W = 3;

  // header elements in coding order
  localparam int unsigned ELEM_MB_TYPE = 0;
  localparam int unsigned ELEM_TRANSFORM = 1;
  localparam int unsigned ELEM_MODE0 = 2;
  localparam int unsigned ELEM_CHROMA = 6;
  localparam int unsigned ELEM_CBP_LUMA = 7;
  localparam int unsigned ELEM_CBP_CHROMA = 8;
  localparam int unsigned ELEM_QP_DELTA = 9;

  // queues
  localparam int unsigned REG_QUEUE_DEPTH = 32;
  localparam int unsigned REG_QUEUE_PTR_W = 5;
  localparam int unsigned BYP_QUEUE_DEPTH = 128;
  localparam int unsigned BYP_QUEUE_PTR_W = 7;
  localparam int unsigned INFO_DEPTH = 4;
  localparam int unsigned INFO_PTR_W = 2;

  // context indices of the macroblock layer
  localparam logic [CTX_W-1:0] CTX_MB_TYPE = 9'd3;
  localparam logic [CTX_W-1:0] CTX_MB_TYPE_LUMA = 9'd6;
  localparam logic [CTX_W-1:0] CTX_MB_TYPE_CHROMA = 9'd7;
  localparam logic [CTX_W-1:0] CTX_MB_TYPE_CHROMA2 = 9'd8;
  localparam logic [CTX_W-1:0] CTX_MB_TYPE_MODE1 = 9'd9;
  localparam logic [CTX_W-1:0] CTX_MB_TYPE_MODE0 = 9'd10;
  localparam logic [CTX_W-1:0] CTX_QP_DELTA = 9'd60;
  localparam logic [CTX_W-1:0] CTX_QP_DELTA_BIN1 = 9'd62;
  localparam logic [CTX_W-1:0] CTX_QP_DELTA_REST = 9'd63;
  localparam logic [CTX_W-1:0] CTX_CHROMA_MODE = 9'd64;
  localparam logic [CTX_W-1:0] CTX_CHROMA_MODE_REST = 9'd67;
  localparam logic [CTX_W-1:0] CTX_PREV_MODE = 9'd68;
  localparam logic [CTX_W-1:0] CTX_REM_MODE = 9'd69;
  localparam logic [CTX_W-1:0] CTX_CBP_LUMA = 9'd73;
  localparam logic [CTX_W-1:0] CTX_CBP_CHROMA = 9'd77;
  localparam logic [CTX_W-1:0] CTX_CBP_CHROMA_AC = 9'd81;
  localparam logic [CTX_W-1:0] CTX_TERMINATE = 9'd276;
  localparam logic [CTX_W-1:0] CTX_TRANSFORM_8X8 = 9'd399;

  // residual block categories (ctxBlockCat)
  typedef enum logic [2:0] {
    CAT_LUMA_DC   = 3'd0,
    CAT_LUMA_AC   = 3'd1,
    CAT_CHROMA_DC = 3'd3,
    CAT_CHROMA_AC = 3'd4,
    CAT_LUMA_8X8  = 3'd5
  } cat_e;

  // coefficient groups of eight words
  typedef enum logic [2:0] {
    GROUP_LUMA0   = 3'd0,
    GROUP_LUMA1   = 3'd1,
    GROUP_LUMA2   = 3'd2,
    GROUP_LUMA3   = 3'd3,
    GROUP_CB      = 3'd4,
    GROUP_CR      = 3'd5,
    GROUP_LUMA_DC = 3'd6
  } group_e;

  typedef enum logic [2:0] {
    STEP_START  = 3'd0,
    STEP_HEADER = 3'd1,
    STEP_BLOCK  = 3'd2,
    STEP_END    = 3'd3,
    STEP_PCM    = 3'd4
  } step_kind_e;

  // I_PCM samples, eight per generator chunk
  localparam int unsigned PCM_CHUNKS = PCM_BYTES / 8;
  localparam int unsigned PCM_CHUNK_W = 6;
  localparam int unsigned RECON_ROW_W = 5;
  localparam int unsigned INTRA_DC = 2;

  // weighted bin count of a macroblock, saturating above the safe bound
  localparam int unsigned WEIGHT_W = 12;

  // one step of a macroblock, from the sequencer to the reader
  typedef struct packed {
    step_kind_e             kind;
    cat_e                   cat;
    logic [3:0]             index;
    logic [COEF_SLOT_W-1:0] slot;
    logic                   pcm;
    mb_luma_info_t          luma;
    mb_chroma_info_t        chroma;
    slice_info_t            slice;
  } step_t;

  // neighbour syntax along one edge of a macroblock
  typedef struct packed {
    logic            pcm;
    logic [1:0][3:0] modes;
    logic            i16;
    logic            chroma_nz;
    logic [1:0]      cbp_luma;
    logic            cbp_chroma_nz;
    logic            cbp_chroma_ac;
    logic            dc;
    logic [3:0]      luma;
    logic [1:0]      chroma_dc;
    logic [1:0][1:0] chroma_ac;
  } edge_t;
  localparam int unsigned EDGE_W = $bits(edge_t);

  // macroblock layer fields with their context increments
  typedef struct packed {
    logic                                     pcm;
    logic [COEF_SLOT_W-1:0]                   slot;
    logic                                     i16;
    logic [1:0]                               i16_mode;
    logic [3:0]                               prev_flag;
    logic [3:0][2:0]                          rem_mode;
    logic [1:0]                               chroma_mode;
    logic [3:0]                               cbp_luma;
    logic [1:0]                               cbp_chroma;
    logic [1:0]                               mb_type_inc;
    logic [1:0]                               t8_inc;
    logic [1:0]                               chroma_inc;
    logic [3:0][1:0]                          cbp_luma_inc;
    logic [1:0]                               cbp_chroma_inc;
    logic [1:0]                               cbp_chroma_ac_inc;
    logic                                     qp_sent;
    logic [5:0]                               qp_code;
    logic                                     qp_inc;
    logic [HDR_ELEMENTS-1:0][HDR_CHUNK_W-1:0] elem_chunk;
    logic [HDR_ELEMENTS-1:0][2:0]             elem_lane;
    logic [HDR_CHUNK_W-1:0]                   last_chunk;
    logic [HDR_CHUNKS-1:0][GEN_CNT_W-1:0]     chunk_count;
  } header_t;

  // one nonzero level of the list, with everything the level engine needs precomputed:
  // bin_end is the end of its prefix bins counted from the first level of the block, and
  // suffix holds abs - 14 for the exp-Golomb suffix of a big level
  typedef struct packed {
    logic                  valid;
    logic                  sign;
    logic                  big;
    logic [PREFIX_W-1:0]   prefix;
    logic [PREFIX_W-1:0]   size;
    logic [BIN_POS_W-1:0]  bin_end;
    logic [2:0]            ctx_first;
    logic [2:0]            ctx_rest;
    logic [SUFFIX_Q_W-1:0] suffix_q;
    logic [MAG_W-1:0]      suffix;
  } level_t;

  typedef struct packed {
    cat_e                         cat;
    logic [POS_W-1:0]             max_pos;
    logic                         cbf;
    logic [1:0]                   cbf_inc;
    logic [BLOCK_COEFS-1:0]       mask;
    logic [BLOCK_COEFS-1:0][15:0] level;
  } raw_block_t;

  typedef struct packed {
    cat_e                     cat;
    logic [POS_W-1:0]         max_pos;
    logic                     cbf;
    logic [1:0]               cbf_inc;
    logic [BLOCK_COEFS-1:0]   mask;
    logic [POS_W-1:0]         last_pos;
    level_t [BLOCK_COEFS-1:0] list;
  } block_t;

  typedef struct packed {
    step_kind_e  kind;
    header_t     header;
    slice_info_t slice;
    logic        last_in_slice;
    raw_block_t  block;
  } raw_item_t;

  typedef struct packed {
    step_kind_e  kind;
    header_t     header;
    slice_info_t slice;
    logic        last_in_slice;
    block_t      block;
  } item_t;
  localparam int unsigned ITEM_W = $bits(item_t);

  // one scan position of the significance map: its flag, whether it comes ahead of the last
  // significant position or is that position, and its two context increments
  typedef struct packed {
    logic       sig;
    logic       ahead;
    logic       at;
    logic [3:0] sig_inc;
    logic [3:0] last_inc;
  } sig_entry_t;

  // one regular channel entry without the slice fields
  typedef struct packed {
    reg_kind_e              kind;
    logic                   bin;
    logic [CTX_W-1:0]       ctx;
    logic [BYP_COUNT_W-1:0] bypass_count;
    logic                   mb_end;
    logic                   waited;
    logic [PIX_W-1:0]       pcm;
  } lane_t;

  // up to eight regular entries produced in one cycle
  typedef struct packed {
    logic [GEN_CNT_W-1:0]  count;
    lane_t [GEN_LANES-1:0] lane;
    logic                  info_push;
    slice_info_t           info;
    logic                  mark;
  } reg_chunk_t;

  // bypass bins of one cycle: the signs of the completed levels, then the suffix and sign of a
  // big level, which always comes last
  typedef struct packed {
    logic [GEN_BYP_CNT_W-1:0] count;
    logic [7:0]               signs;
    logic [2:0]               lead;
    logic                     big;
    logic                     big_sign;
    logic [SUFFIX_Q_W-1:0]    suffix_q;
    logic [MAG_W-1:0]         suffix;
  } byp_chunk_t;

  function automatic lane_t regular(input logic [CTX_W-1:0] ctx, input logic bin);
    lane_t lane;
    lane      = '0;
    lane.kind = REG_BIN;
    lane.bin  = bin;
    lane.ctx  = ctx;
    return lane;
  endfunction

  function automatic lane_t terminate(input logic bin, input logic mb_end);
    lane_t lane;
    lane        = '0;
    lane.kind   = REG_TERMINATE;
    lane.bin    = bin;
    lane.ctx    = CTX_TERMINATE;
    lane.mb_end = mb_end;
    return lane;
  endfunction

  function automatic lane_t pcm_sample(input logic [PIX_W-1:0] sample, input logic last);
    lane_t lane;
    lane      = '0;
    lane.kind = REG_PCM;
    lane.bin  = last;
    lane.pcm  = sample;
    return lane;
  endfunction

  // bins of each header element, except the mb_qp_delta bins beyond the seventh
  function automatic logic [HDR_ELEMENTS-1:0][2:0] header_lengths(
      input logic pcm, input logic i16, input logic [3:0] prev_flag, input logic [1:0] chroma_mode,
      input logic [1:0] cbp_chroma, input logic qp_sent, input logic [5:0] qp_code);
    logic [HDR_ELEMENTS-1:0][2:0] length;
    length = '0;
    if (pcm) begin
      length[ELEM_MB_TYPE] = 3'd2;
      return length;
    end
    if (i16) begin
      length[ELEM_MB_TYPE] = (cbp_chroma != '0) ? 3'd7 : 3'd6;
    end else begin
      length[ELEM_MB_TYPE]   = 3'd1;
      length[ELEM_TRANSFORM] = 3'd1;
      for (int b = 0; b < 4; b++) begin
        length[ELEM_MODE0+b] = prev_flag[b] ? 3'd1 : 3'd4;
      end
      length[ELEM_CBP_LUMA]   = 3'd4;
      length[ELEM_CBP_CHROMA] = (cbp_chroma == '0) ? 3'd1 : 3'd2;
    end
    length[ELEM_CHROMA] = (chroma_mode == 2'd3) ? 3'd3 : 3'(chroma_mode) + 3'd1;
    if (qp_sent) begin
      length[ELEM_QP_DELTA] = (qp_code >= 6'(HDR_ELEM_BINS)) ? 3'(HDR_ELEM_BINS)
                                                             : 3'(qp_code) + 3'd1;
    end
    return length;
  endfunction

  // context bases of the residual categories
  function automatic logic [CTX_W-1:0] cbf_base(input cat_e cat);
    case (cat)
      CAT_LUMA_DC:   return 9'd85;
      CAT_LUMA_AC:   return 9'd89;
      CAT_CHROMA_DC: return 9'd97;
      default:       return 9'd101;
    endcase
  endfunction

  function automatic logic [CTX_W-1:0] sig_base(input cat_e cat);
    case (cat)
      CAT_LUMA_DC:   return 9'd105;
      CAT_LUMA_AC:   return 9'd120;
      CAT_CHROMA_DC: return 9'd149;
      CAT_CHROMA_AC: return 9'd152;
      default:       return 9'd402;
    endcase
  endfunction

  function automatic logic [CTX_W-1:0] last_base(input cat_e cat);
    case (cat)
      CAT_LUMA_DC:   return 9'd166;
      CAT_LUMA_AC:   return 9'd181;
      CAT_CHROMA_DC: return 9'd210;
      CAT_CHROMA_AC: return 9'd213;
      default:       return 9'd417;
    endcase
  endfunction

  function automatic logic [CTX_W-1:0] level_base(input cat_e cat);
    case (cat)
      CAT_LUMA_DC:   return 9'd227;
      CAT_LUMA_AC:   return 9'd237;
      CAT_CHROMA_DC: return 9'd257;
      CAT_CHROMA_AC: return 9'd266;
      default:       return 9'd426;
    endcase
  endfunction

  function automatic logic [POS_W-1:0] max_pos(input cat_e cat);
    case (cat)
      CAT_LUMA_DC:   return 6'd15;
      CAT_LUMA_AC:   return 6'd14;
      CAT_CHROMA_DC: return 6'd3;
      CAT_CHROMA_AC: return 6'd14;
      default:       return 6'd63;
    endcase
  endfunction

  // frame-coded 8x8 significance increments (ctxIdxInc by scan position)
  function automatic logic [3:0] sig_inc_8x8(input logic [POS_W-1:0] pos);
    case (pos)
      6'd0: return 4'd0;
      6'd1: return 4'd1;
      6'd2: return 4'd2;
      6'd3: return 4'd3;
      6'd4: return 4'd4;
      6'd5: return 4'd5;
      6'd6: return 4'd5;
      6'd7: return 4'd4;
      6'd8: return 4'd4;
      6'd9: return 4'd3;
      6'd10: return 4'd3;
      6'd11: return 4'd4;
      6'd12: return 4'd4;
      6'd13: return 4'd4;
      6'd14: return 4'd5;
      6'd15: return 4'd5;
      6'd16: return 4'd4;
      6'd17: return 4'd4;
      6'd18: return 4'd4;
      6'd19: return 4'd4;
      6'd20: return 4'd3;
      6'd21: return 4'd3;
      6'd22: return 4'd6;
      6'd23: return 4'd7;
      6'd24: return 4'd7;
      6'd25: return 4'd7;
      6'd26: return 4'd8;
      6'd27: return 4'd9;
      6'd28: return 4'd10;
      6'd29: return 4'd9;
      6'd30: return 4'd8;
      6'd31: return 4'd7;
      6'd32: return 4'd7;
      6'd33: return 4'd6;
      6'd34: return 4'd11;
      6'd35: return 4'd12;
      6'd36: return 4'd13;
      6'd37: return 4'd11;
      6'd38: return 4'd6;
      6'd39: return 4'd7;
      6'd40: return 4'd8;
      6'd41: return 4'd9;
      6'd42: return 4'd14;
      6'd43: return 4'd10;
      6'd44: return 4'd9;
      6'd45: return 4'd8;
      6'd46: return 4'd6;
      6'd47: return 4'd11;
      6'd48: return 4'd12;
      6'd49: return 4'd13;
      6'd50: return 4'd11;
      6'd51: return 4'd6;
      6'd52: return 4'd9;
      6'd53: return 4'd14;
      6'd54: return 4'd10;
      6'd55: return 4'd9;
      6'd56: return 4'd11;
      6'd57: return 4'd12;
      6'd58: return 4'd13;
      6'd59: return 4'd11;
      6'd60: return 4'd14;
      6'd61: return 4'd10;
      default: return 4'd12;
    endcase
  endfunction

  function automatic logic [3:0] last_inc_8x8(input logic [POS_W-1:0] pos);
    if (pos == 6'd0) begin
      return 4'd0;
    end else if (pos < 6'd16) begin
      return 4'd1;
    end else if (pos < 6'd32) begin
      return 4'd2;
    end else if (pos < 6'd40) begin
      return 4'd3;
    end else if (pos < 6'd48) begin
      return 4'd4;
    end else begin
      return 4'd5 + 4'(pos[3:2]);
    end
  endfunction

  function automatic logic [3:0] sig_increment(input cat_e cat, input logic [POS_W-1:0] pos);
    case (cat)
      CAT_LUMA_8X8:  return sig_inc_8x8(pos);
      CAT_CHROMA_DC: return (pos > 6'd2) ? 4'd2 : pos[3:0];
      default:       return pos[3:0];
    endcase
  endfunction

  function automatic logic [3:0] last_increment(input cat_e cat, input logic [POS_W-1:0] pos);
    case (cat)
      CAT_LUMA_8X8:  return last_inc_8x8(pos);
      CAT_CHROMA_DC: return (pos > 6'd2) ? 4'd2 : pos[3:0];
      default:       return pos[3:0];
    endcase
  endfunction

  // 4x4 block index from its position in 4x4 units
  function automatic logic [3:0] blk4x4(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

endpackage
