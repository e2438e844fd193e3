module alr_se_gen
  import alr_pkg::*;
  import alr_se_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_abort,

    // prepared items
    input  logic  i_item_valid,
    output logic  o_item_pop,
    input  item_t i_item,

    // room downstream, counting the chunks in flight
    input logic i_reg_room,
    input logic i_byp_room,
    input logic i_info_room,

    // I_PCM samples from the reconstruction part
    output logic [COEF_SLOT_W-1:0] o_pcm_slot,
    output logic [RECON_ROW_W-1:0] o_pcm_row,
    input  logic [COEF_WORD_W-1:0] i_pcm_row,

    // a long outstanding run in the coder, and the end of a macroblock whose verdict is awaited
    input  logic i_run_long,
    output logic o_mb_end,
    output logic o_mb_unsafe,

    output logic       o_chunk_valid,
    output reg_chunk_t o_reg_chunk,
    output logic       o_byp_valid,
    output byp_chunk_t o_byp_chunk,

    output logic o_busy,
    output logic o_idle
);

  typedef enum logic [2:0] {
    PHASE_FIRST  = 3'd0,
    PHASE_HEADER = 3'd1,
    PHASE_TAIL   = 3'd2,
    PHASE_SIG    = 3'd3,
    PHASE_LEVEL  = 3'd4
  } phase_e;

  // item being coded, everything but the level list
  typedef struct packed {
    step_kind_e  kind;
    header_t     header;
    slice_info_t slice;
    logic        last_in_slice;
    cat_e        cat;
    logic        last_at_end;
    logic        cbf;
    logic [1:0]  cbf_inc;
  } current_t;

  logic                         cur_valid_r;
  current_t                     cur_r;
  phase_e                       phase_r;
  logic       [HDR_CHUNK_W-1:0] hdr_chunk_r;
  logic       [            5:0] tail_r;
  sig_entry_t [BLOCK_COEFS-1:0] sig_r;
  sig_entry_t [BLOCK_COEFS-1:0] sig_shifted;
  sig_entry_t [BLOCK_COEFS-1:0] sig_fresh;
  logic                         half_r;
  level_t     [BLOCK_COEFS-1:0] list_r;
  logic       [  BIN_POS_W-1:0] bin_pos_r;
  logic       [  BIN_POS_W-1:0] bin_limit_r;
  logic       [  BIN_POS_W-1:0] bin_start_r;
  logic                         chunk_valid_r;
  reg_chunk_t                   reg_chunk_r;
  logic                         byp_valid_r;
  byp_chunk_t                   byp_chunk_r;
  logic       [PCM_CHUNK_W-1:0] pcm_chunk_r;
  logic       [   WEIGHT_W-1:0] weight_r;
  logic       [   WEIGHT_W-1:0] weight_nxt;
  logic       [            4:0] regular_bins;
  logic       [            4:0] chunk_bins_r;
  logic                         drop;
  logic                         pcm_row_half;

  header_t                      header;
  logic                         load;
  logic                         fire;
  logic                         done;
  reg_chunk_t                   chunk;
  logic                         need_byp;
  logic                         need_info;

  // header packer
  lane_t      [  GEN_LANES-1:0] hdr_lane;
  logic       [  GEN_CNT_W-1:0] hdr_count;
  logic                         hdr_last;
  logic                         hdr_tail;

  // significance map
  lane_t      [  GEN_LANES-1:0] sig_lane;
  logic       [  GEN_CNT_W-1:0] sig_count;
  logic       [            7:0] sig_taken;
  logic                         sig_half;
  logic                         sig_done;

  // levels
  lane_t      [  GEN_LANES-1:0] lev_lane;
  logic       [  GEN_CNT_W-1:0] lev_count;
  logic       [            7:0] lev_taken;
  level_t     [BLOCK_COEFS-1:0] list_shifted;
  logic                         lev_done;
  logic       [  BIN_POS_W-1:0] lev_pos;
  logic       [  BIN_POS_W-1:0] lev_limit;
  logic       [  BIN_POS_W-1:0] lev_start;
  byp_chunk_t                   lev_byp;

  assign header     = cur_r.header;
  assign drop       = i_flush || i_abort;

  // the next item is taken in the cycle the current one finishes, so the engines below start
  // from their own registers and never from the fifo output
  assign load       = i_item_valid && (!cur_valid_r || (fire && done));
  assign o_item_pop = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      cur_valid_r <= 1'b0;
    end else if (load) begin
      cur_valid_r <= 1'b1;
    end else if (fire && done) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_r.kind          <= i_item.kind;
      cur_r.header        <= i_item.header;
      cur_r.slice         <= i_item.slice;
      cur_r.last_in_slice <= i_item.last_in_slice;
      cur_r.cat           <= i_item.block.cat;
      cur_r.last_at_end   <= i_item.block.last_pos == i_item.block.max_pos;
      cur_r.cbf           <= i_item.block.cbf;
      cur_r.cbf_inc       <= i_item.block.cbf_inc;
    end
  end

  // header
  alr_se_gen_hdr u_hdr (
      .i_header(header),
      .i_chunk (hdr_chunk_r),
      .o_lane  (hdr_lane),
      .o_count (hdr_count),
      .o_last  (hdr_last),
      .o_tail  (hdr_tail)
  );

  // significance map
  alr_se_gen_sig u_sig (
      .i_cat        (cur_r.cat),
      .i_window     (sig_r[8:0]),
      .i_last_at_end(cur_r.last_at_end),
      .i_half       (half_r),
      .i_cbf        (phase_r == PHASE_FIRST && cur_r.cat != CAT_LUMA_8X8),
      .i_cbf_ctx    (cbf_base(cur_r.cat) + CTX_W'(cur_r.cbf_inc)),
      .o_lane       (sig_lane),
      .o_count      (sig_count),
      .o_taken      (sig_taken),
      .o_half       (sig_half),
      .o_done       (sig_done)
  );
  // levels

  alr_se_gen_lev u_lev (
      .i_cat   (cur_r.cat),
      .i_window(list_r[7:0]),
      .i_more  (list_r[8].valid),
      .i_pos   (bin_pos_r),
      .i_limit (bin_limit_r),
      .i_start (bin_start_r),
      .o_lane  (lev_lane),
      .o_count (lev_count),
      .o_taken (lev_taken),
      .o_done  (lev_done),
      .o_pos   (lev_pos),
      .o_limit (lev_limit),
      .o_start (lev_start),
      .o_byp   (lev_byp)
  );

  // chunk of this cycle
  always_comb begin
    chunk     = '0;
    done      = 1'b0;
    need_byp  = 1'b0;
    need_info = 1'b0;
    case (cur_r.kind)
      STEP_PCM: begin
        chunk.count = 4'(GEN_LANES);
        for (int k = 0; k < GEN_LANES; k++) begin
          chunk.lane[k] = pcm_sample(
            i_pcm_row[8*(8*32'(pcm_row_half)+k)+:8],
            32'(pcm_chunk_r) == PCM_CHUNKS - 1 && k == GEN_LANES - 1
          );
        end
        done = 32'(pcm_chunk_r) == PCM_CHUNKS - 1;
      end
      STEP_START: begin
        chunk.count        = 4'd1;
        chunk.lane[0]      = '0;
        chunk.lane[0].kind = REG_SLICE_START;
        chunk.info_push    = 1'b1;
        chunk.info         = cur_r.slice;
        need_info          = 1'b1;
        done               = 1'b1;
      end
      STEP_END: begin
        chunk.count   = 4'd1;
        chunk.lane[0] = terminate(cur_r.last_in_slice, 1'b1);
        if (cur_r.last_in_slice) begin
          chunk.count        = 4'd2;
          chunk.lane[1]      = '0;
          chunk.lane[1].kind = REG_SLICE_END;
          chunk.info_push    = 1'b1;
          chunk.info         = cur_r.slice;
          need_info          = 1'b1;
        end
        done = 1'b1;
      end
      STEP_HEADER: begin
        if (phase_r == PHASE_TAIL) begin
          for (int k = 0; k < GEN_LANES; k++) begin
            if (tail_r + 6'(k) <= header.qp_code) begin
              chunk.lane[k] = regular(CTX_QP_DELTA_REST, tail_r + 6'(k) < header.qp_code);
              chunk.count   = 4'(k + 1);
            end
          end
          done = tail_r + 6'd8 > header.qp_code;
        end else begin
          chunk.lane  = hdr_lane;
          chunk.count = hdr_count;
          done        = hdr_last && !hdr_tail;
        end
      end
      default: begin
        if (phase_r == PHASE_LEVEL) begin
          chunk.lane  = lev_lane;
          chunk.count = lev_count;
          need_byp    = 1'b1;
          done        = lev_done;
        end else if (phase_r == PHASE_FIRST && cur_r.cat != CAT_LUMA_8X8 && !cur_r.cbf) begin
          chunk.count   = 4'd1;
          chunk.lane[0] = regular(cbf_base(cur_r.cat) + CTX_W'(cur_r.cbf_inc), 1'b0);
          done          = 1'b1;
        end else begin
          chunk.lane  = sig_lane;
          chunk.count = sig_count;
        end
      end
    endcase
  end

  assign fire = cur_valid_r && i_reg_room && (!need_byp || i_byp_room)
              && (!need_info || i_info_room);

  // I_PCM chunk order: luma rows in halves, then the Cb halves and the Cr halves of the chroma rows
  always_comb begin
    if (pcm_chunk_r < 6'd32) begin
      o_pcm_row    = RECON_ROW_W'(pcm_chunk_r[4:1]);
      pcm_row_half = pcm_chunk_r[0];
    end else begin
      o_pcm_row    = RECON_ROW_W'(16 + 32'(pcm_chunk_r[2:0]));
      pcm_row_half = pcm_chunk_r >= 6'd40;
    end
  end

  assign o_pcm_slot = header.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      pcm_chunk_r <= '0;
    end else if (fire && cur_r.kind == STEP_PCM) begin
      pcm_chunk_r <= done ? '0 : pcm_chunk_r + 1'b1;
    end
  end

  // weighted bins 2 R + B of the macroblock, tokens and samples not counted, held at the bound.
  // the sum is taken from the chunk registers one cycle late, to keep it off the engines' paths,
  // and the end of the macroblock adds its terminate bin and the chunks still in the registers.
  always_comb begin
    case (cur_r.kind)
      STEP_START, STEP_PCM, STEP_END: regular_bins = '0;
      default:                        regular_bins = 5'(chunk.count);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      chunk_bins_r <= regular_bins;
    end
  end

  always_comb begin
    logic [WEIGHT_W:0] sum;
    sum = {1'b0, weight_r} + (WEIGHT_W + 1)'(chunk_valid_r ? {chunk_bins_r, 1'b0} : '0)
        + (WEIGHT_W + 1)'(byp_valid_r ? byp_chunk_r.count : '0);
    weight_nxt = sum[WEIGHT_W] ? '1 : sum[WEIGHT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop || o_mb_end) begin
      weight_r <= '0;
    end else begin
      weight_r <= weight_nxt;
    end
  end

  assign o_mb_end    = fire && cur_r.kind == STEP_END;
  // The verdict is also awaited while the coder holds a long outstanding run, because that run
  // may become final inside the macroblock and pass MB_FINAL_LIMIT whatever its weight.
  assign o_mb_unsafe = weight_nxt >= WEIGHT_W'(MB_LIMIT_SAFE - 1) || i_run_long;

  // phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      phase_r     <= PHASE_FIRST;
      hdr_chunk_r <= '0;
      tail_r      <= '0;
    end else if (load) begin
      phase_r     <= PHASE_FIRST;
      hdr_chunk_r <= '0;
    end else if (fire) begin
      if (done) begin
        phase_r <= PHASE_FIRST;
      end else begin
        case (cur_r.kind)
          STEP_HEADER: begin
            if (phase_r == PHASE_TAIL) begin
              tail_r <= tail_r + 6'd8;
            end else if (hdr_last) begin
              phase_r <= PHASE_TAIL;
              tail_r  <= 6'(HDR_ELEM_BINS);
            end else begin
              phase_r     <= PHASE_HEADER;
              hdr_chunk_r <= hdr_chunk_r + 1'b1;
            end
          end
          STEP_BLOCK: begin
            if (phase_r == PHASE_FIRST || phase_r == PHASE_SIG) begin
              phase_r <= sig_done ? PHASE_LEVEL : PHASE_SIG;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // significance map, one entry per scan position with its flags and context increments
  always_comb begin
    logic [GEN_LANES:0] by;
    for (int p = 0; p < BLOCK_COEFS; p++) begin
      sig_fresh[p].sig      = i_item.block.mask[p];
      sig_fresh[p].ahead    = POS_W'(p) < i_item.block.last_pos;
      sig_fresh[p].at       = POS_W'(p) == i_item.block.last_pos;
      sig_fresh[p].sig_inc  = sig_increment(i_item.block.cat, POS_W'(p));
      sig_fresh[p].last_inc = last_increment(i_item.block.cat, POS_W'(p));
    end

    by[0] = !sig_taken[0];
    for (int k = 1; k < GEN_LANES; k++) begin
      by[k] = sig_taken[k-1] && !sig_taken[k];
    end
    by[GEN_LANES] = sig_taken[GEN_LANES-1];
    sig_shifted   = '0;
    for (int p = 0; p < BLOCK_COEFS; p++) begin
      for (int k = 0; k <= GEN_LANES; k++) begin
        if (by[k] && p + k < BLOCK_COEFS) begin
          sig_shifted[p] = sig_shifted[p] | sig_r[p+k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      sig_r  <= sig_fresh;
      half_r <= 1'b0;
    end else if (fire && cur_r.kind == STEP_BLOCK
                 && (phase_r == PHASE_FIRST || phase_r == PHASE_SIG)) begin
      sig_r  <= sig_shifted;
      half_r <= sig_half;
    end
  end

  // level list, shifted by the levels taken, selected straight from their thermometer
  always_comb begin
    logic [GEN_LANES:0] by;
    by[0] = !lev_taken[0];
    for (int k = 1; k < GEN_LANES; k++) begin
      by[k] = lev_taken[k-1] && !lev_taken[k];
    end
    by[GEN_LANES] = lev_taken[GEN_LANES-1];
    list_shifted  = '0;
    for (int r = 0; r < BLOCK_COEFS; r++) begin
      for (int k = 0; k <= GEN_LANES; k++) begin
        if (by[k] && r + k < BLOCK_COEFS) begin
          list_shifted[r] = list_shifted[r] | list_r[r+k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && i_item.kind == STEP_BLOCK && i_item.block.cbf) begin
      list_r      <= i_item.block.list;
      bin_pos_r   <= '0;
      bin_limit_r <= BIN_POS_W'(GEN_LANES);
      bin_start_r <= '0;
    end else if (fire && phase_r == PHASE_LEVEL) begin
      list_r      <= list_shifted;
      bin_pos_r   <= lev_pos;
      bin_limit_r <= lev_limit;
      bin_start_r <= lev_start;
    end
  end

  // chunk registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      chunk_valid_r <= 1'b0;
      byp_valid_r   <= 1'b0;
    end else begin
      chunk_valid_r <= fire && chunk.count != '0;
      byp_valid_r   <= fire && need_byp && lev_byp.count != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      reg_chunk_r      <= chunk;
      reg_chunk_r.mark <= o_mb_end && o_mb_unsafe;
      for (int lane = 0; lane < GEN_LANES; lane++) begin
        reg_chunk_r.lane[lane].waited <= o_mb_end && o_mb_unsafe && chunk.lane[lane].mb_end;
      end
    end
    if (fire && need_byp) begin
      byp_chunk_r <= lev_byp;
    end
  end

  assign o_chunk_valid = chunk_valid_r;
  assign o_reg_chunk   = reg_chunk_r;
  assign o_byp_valid   = byp_valid_r;
  assign o_byp_chunk   = byp_chunk_r;
  assign o_busy        = load || fire || chunk_valid_r || byp_valid_r;
  assign o_idle        = !cur_valid_r && !chunk_valid_r && !byp_valid_r;

`ifndef SYNTHESIS
  a_chunk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire |-> 32'(chunk.count) <= GEN_LANES && 32'(lev_byp.count) <= GEN_BYP)
  else $error("chunk beyond its lanes");

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire && !done |-> chunk.count != '0)
  else $error("generator cycle without a bin, item %0d phase %0d", cur_r.kind, phase_r);

  a_level_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire && phase_r == PHASE_LEVEL |-> list_r[0].valid)
  else $error("level engine beyond its list");

  a_pcm_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    cur_valid_r && cur_r.kind == STEP_PCM |-> header.pcm)
  else $error("sample item without its I_PCM header");

  a_item_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !$isunknown(i_item_valid))
  else $error("item valid unknown");
`endif

endmodule
