module alr_rec
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_rec_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    output logic o_idle,
    output logic o_busy,

    // blocks from fine decision
    input  logic      i_blk_valid,
    output logic      o_blk_ready,
    input  rec_blk_t  i_blk,
    output logic      o_done_valid,
    output rec_done_t o_done,

    // coefficient buffer
    output logic                   o_coef_wr_valid,
    output logic [COEF_SLOT_W-1:0] o_coef_wr_slot,
    output logic [            4:0] o_coef_wr_word,
    output logic [COEF_WORD_W-1:0] o_coef_wr_data,

    // reconstruction store
    output logic                               o_recon_wr_valid,
    output logic [            COEF_SLOT_W-1:0] o_recon_wr_slot,
    output logic [$clog2(RECON_LUMA_ROWS)-1:0] o_recon_wr_row,
    output logic [             LINE_BYTES-1:0] o_recon_wr_mask,
    output logic [                 WORD_W-1:0] o_recon_wr_data,

    // top-line commit
    output logic                     o_nbr_wr_valid,
    input  logic                     i_nbr_wr_ready,
    output nbr_wr_req_t              o_nbr_wr_req,
    output logic        [WORD_W-1:0] o_nbr_wr_data,
    output nbr_syntax_t              o_nbr_wr_syntax
);

  localparam int unsigned TAGS = 2 ** TAG_W;
  localparam int unsigned STAGES = 7;
  localparam int unsigned FWD_LAST = 1;
  localparam int unsigned QUANT_LAST = 3;
  localparam int unsigned DEQ_LAST = 4;
  localparam int unsigned FRONT = DEQ_LAST + 1;

  typedef struct packed {
    logic [RUN_ID_W-1:0]        id;
    logic                       final_run;
    logic [1:0]                 cand;
    logic [TAG_W-1:0]           tag;
    logic [1:0]                 blk;
    logic                       i16;
    logic                       zero;
    logic                       pass2;
    logic [I8_MODE_W-1:0]       mode;
    qp_split_t                  split;
    logic [COEF_SLOT_W-1:0]     slot;
    nbr_wr_req_t                nbr;
    coef_t [3:0]                dc_level;
    logic [1:0][1:0][DEQ_W-1:0] dcy;
  } meta_t;

  typedef enum logic [1:0] {
    I16_IDLE,
    I16_COLLECT,
    I16_WAIT_DC,
    I16_INJECT
  } i16_state_e;

  // pipeline state
  logic       [      STAGES-1:0]                    valid_r;
  logic       [      STAGES-1:0]                    stage_in;
  meta_t      [      STAGES-1:0]                    meta_r;
  blk_pix_t   [       FRONT-1:0]                    pred_r;
  blk_coef_t  [STAGES-FRONT-1:0]                    level_r;
  logic                                             adv;
  logic                                             run_fire;
  logic                                             commit_fire;
  meta_t                                            in_meta;
  meta_t                                            inject_meta;
  logic                                             inject;
  logic                                             injecting;
  logic                                             to_dequant;
  logic                                             to_store;
  logic                                             deq_pre_load;
  logic                                             deq_pre_i16;

  // datapath results
  logic                                             fwd_valid;
  blk_coef_t                                        fwd_coef;
  logic                                             quant_valid;
  blk_coef_t                                        quant_level;
  blk_coef_t                                        deq_level_in;
  logic                                             deq_valid;
  blk_coef_t                                        deq_level;
  logic       [             7:0][7:0][   DEQ_W-1:0] deq_out;
  logic                                             inv_valid;
  blk_pix_t                                         inv_recon;

  // run table
  logic       [    RUN_ID_W-1:0]                    next_id_r;
  logic       [        TAGS-1:0][3:0][RUN_ID_W-1:0] latest_id_r;
  logic       [        TAGS-1:0][3:0]               decided_r;

  // intra 16x16 store and dc path
  i16_state_e                                       i16_state_r;
  i16_state_e                                       i16_state_nxt;
  logic       [             1:0]                    i16_count_r;
  logic       [             1:0]                    inject_quad_r;
  logic       [             3:0]                    stored_r;
  meta_t                                            i16_meta_r;
  blk_coef_t  [             3:0]                    store_level_r;
  blk_pix_t   [             3:0]                    store_pred_r;
  coef_t      [             3:0][3:0]               dc_in_r;
  logic                                             dc_start_r;
  logic                                             dc_ready_r;
  logic                                             dc_valid;
  coef_t      [             3:0][3:0]               dc_level;
  logic       [             3:0][3:0][   DEQ_W-1:0] dc_dcy;
  logic                                             i16_accept;

  // output stage
  logic                                             out_valid_r;
  out_meta_t                                        out_meta;
  logic                                             superseded;
  logic                                             decided;
  logic                                             out_wait;
  logic                                             out_idle;
  logic                                             out_active;
  blk_coef_t                                        out_level;

  logic       [       ENTRY_W:0]                    order_count_r;

  // input
  // An Intra 16x16 macroblock starts only when at most three blocks wait for the coefficient
  // writer, so its four quadrants always find room in the writer queue when they commit.
  assign i16_accept = ((i16_state_r == I16_IDLE) && (!i_blk.i16 || (32'(order_count_r) <= 3)))
      || ((i16_state_r == I16_COLLECT) && i_blk.i16 && (i_blk.blk == i16_count_r)
          && (i_blk.tag == i16_meta_r.tag));
  assign o_blk_ready = (i_blk.op == REC_COMMIT) || (adv && i16_accept);
  assign run_fire = i_blk_valid && o_blk_ready && (i_blk.op == REC_RUN);
  assign commit_fire = i_blk_valid && o_blk_ready && (i_blk.op == REC_COMMIT);

  always_comb begin
    in_meta           = '0;
    in_meta.id        = next_id_r;
    in_meta.final_run = i_blk.final_run;
    in_meta.cand      = i_blk.cand;
    in_meta.tag       = i_blk.tag;
    in_meta.blk       = i_blk.blk;
    in_meta.i16       = i_blk.i16;
    in_meta.zero      = i_blk.zero;
    in_meta.mode      = i_blk.mode;
    in_meta.split     = qp_split(i_blk.qp);
    in_meta.slot      = i_blk.slot;
    in_meta.nbr       = i_blk.nbr;
  end

  // pipeline control
  assign injecting  = (i16_state_r == I16_INJECT);
  assign inject     = injecting && adv;
  assign to_store   = valid_r[QUANT_LAST] && meta_r[QUANT_LAST].i16 && !meta_r[QUANT_LAST].pass2;
  assign to_dequant = (valid_r[QUANT_LAST] && !to_store) || injecting;

  always_comb begin
    stage_in           = {valid_r[STAGES-2:0], run_fire};
    stage_in[DEQ_LAST] = to_dequant;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (adv) begin
      valid_r <= stage_in;
    end
  end

  always_comb begin
    inject_meta           = i16_meta_r;
    inject_meta.blk       = inject_quad_r;
    inject_meta.pass2     = 1'b1;
    inject_meta.final_run = 1'b1;
    inject_meta.cand      = '0;
    for (int sub = 0; sub < 4; sub++) begin
      int unsigned raster;
      raster                    = ZIGZAG4[{inject_quad_r, 2'(sub)}];
      inject_meta.dc_level[sub] = dc_level[raster/4][raster%4];
    end
    for (int sub_y = 0; sub_y < 2; sub_y++) begin
      for (int sub_x = 0; sub_x < 2; sub_x++) begin
        inject_meta.dcy[sub_y][sub_x] =
            dc_dcy[2*32'(inject_quad_r[1])+sub_y][2*32'(inject_quad_r[0])+sub_x];
      end
    end
    inject_meta.id = latest_id_r[i16_meta_r.tag][inject_quad_r];
  end

  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < STAGES; stage++) begin
      if (adv && stage_in[stage]) begin
        if (stage == 0) begin
          meta_r[stage] <= in_meta;
        end else if ((stage == DEQ_LAST) && injecting) begin
          meta_r[stage] <= inject_meta;
        end else begin
          meta_r[stage] <= meta_r[stage-1];
        end
      end
    end
    for (int stage = 0; stage < FRONT; stage++) begin
      if (adv && stage_in[stage]) begin
        if (stage == 0) begin
          pred_r[stage] <= i_blk.pred;
        end else if ((stage == DEQ_LAST) && injecting) begin
          pred_r[stage] <= store_pred_r[inject_quad_r];
        end else begin
          pred_r[stage] <= pred_r[stage-1];
        end
      end
    end
    for (int stage = FRONT; stage < STAGES; stage++) begin
      if (adv && stage_in[stage]) begin
        level_r[stage-FRONT] <= (stage == FRONT) ? deq_level : level_r[stage-FRONT-1];
      end
    end
  end

  // datapath
  alr_rec_fwd u_fwd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_adv  (adv),
      .i_valid(run_fire),
      .i_small(i_blk.i16),
      .i_src  (i_blk.src),
      .i_pred (i_blk.pred),
      .o_valid(fwd_valid),
      .o_coef (fwd_coef)
  );

  alr_rec_quant u_quant (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_adv      (adv),
      .i_pre_valid(valid_r[0]),
      .i_pre_small(meta_r[0].i16),
      .i_pre_split(meta_r[0].split),
      .i_valid    (fwd_valid),
      .i_zero     (meta_r[FWD_LAST].zero),
      .i_coef     (fwd_coef),
      .o_valid    (quant_valid),
      .o_level    (quant_level)
  );

  // The second pass takes its constants while the dc path runs, because no other block can
  // reach the dequantizer until its last quadrant has been injected.
  assign deq_pre_i16  = (i16_state_r == I16_WAIT_DC);
  assign deq_pre_load = (adv && valid_r[QUANT_LAST-1]) || deq_pre_i16;
  assign deq_level_in = injecting ? store_level_r[inject_quad_r] : quant_level;

  alr_rec_dequant u_dequant (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_adv      (adv),
      .i_pre_load (deq_pre_load),
      .i_pre_small(deq_pre_i16 || meta_r[QUANT_LAST-1].i16),
      .i_pre_split(deq_pre_i16 ? i16_meta_r.split : meta_r[QUANT_LAST-1].split),
      .i_valid    (to_dequant),
      .i_level    (deq_level_in),
      .o_valid    (deq_valid),
      .o_level    (deq_level),
      .o_deq      (deq_out)
  );

  alr_rec_inv u_inv (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_adv   (adv),
      .i_valid (deq_valid),
      .i_small (meta_r[DEQ_LAST].i16),
      .i_dc_sel(meta_r[DEQ_LAST].pass2),
      .i_dc    (meta_r[DEQ_LAST].dcy),
      .i_deq   (deq_out),
      .i_pred  (pred_r[DEQ_LAST]),
      .o_valid (inv_valid),
      .o_recon (inv_recon)
  );

  // run table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      next_id_r <= '0;
      decided_r <= '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        for (int blk = 0; blk < 4; blk++) begin
          latest_id_r[tag][blk] <= '0;
        end
      end
    end else begin
      if (run_fire) begin
        next_id_r                         <= next_id_r + 1'b1;
        latest_id_r[i_blk.tag][i_blk.blk] <= next_id_r;
        decided_r[i_blk.tag][i_blk.blk]   <= i_blk.final_run;
      end
      if (commit_fire) begin
        decided_r[i_blk.tag][i_blk.blk] <= 1'b1;
      end
    end
  end

  // intra 16x16 sequencing
  always_comb begin
    i16_state_nxt = i16_state_r;
    case (i16_state_r)
      I16_IDLE: begin
        if (run_fire && i_blk.i16) begin
          i16_state_nxt = I16_COLLECT;
        end
      end
      I16_COLLECT: begin
        if (run_fire && (i16_count_r == 2'd3)) begin
          i16_state_nxt = I16_WAIT_DC;
        end
      end
      I16_WAIT_DC: begin
        if ((dc_ready_r || dc_valid) && (stored_r == 4'hf)) begin
          i16_state_nxt = I16_INJECT;
        end
      end
      I16_INJECT: begin
        if (adv && (i16_count_r == 2'd3)) begin
          i16_state_nxt = I16_IDLE;
        end
      end
      default: i16_state_nxt = I16_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      i16_state_r   <= I16_IDLE;
      i16_count_r   <= '0;
      inject_quad_r <= '0;
      stored_r      <= '0;
      dc_start_r    <= 1'b0;
      dc_ready_r    <= 1'b0;
    end else begin
      i16_state_r <= i16_state_nxt;
      dc_start_r  <= 1'b0;
      if (run_fire && i_blk.i16) begin
        i16_count_r <= i16_count_r + 1'b1;
      end
      if ((i16_state_r == I16_WAIT_DC) && (i16_state_nxt == I16_INJECT)) begin
        i16_count_r   <= '0;
        inject_quad_r <= QUAD_ORDER[0];
      end
      if (inject) begin
        i16_count_r   <= i16_count_r + 1'b1;
        inject_quad_r <= QUAD_ORDER[i16_count_r+1'b1];
      end
      if (adv && to_store) begin
        stored_r[meta_r[QUANT_LAST].blk] <= 1'b1;
      end
      if (adv && fwd_valid && meta_r[FWD_LAST].i16 && (meta_r[FWD_LAST].blk == 2'd3)) begin
        dc_start_r <= 1'b1;
      end
      if (dc_valid) begin
        dc_ready_r <= 1'b1;
      end
      if (inject && (i16_count_r == 2'd3)) begin
        stored_r   <= '0;
        dc_ready_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_fire && i_blk.i16 && (i16_state_r == I16_IDLE)) begin
      i16_meta_r <= in_meta;
    end
    if (adv && to_store) begin
      store_level_r[meta_r[QUANT_LAST].blk] <= quant_level;
      store_pred_r[meta_r[QUANT_LAST].blk]  <= pred_r[QUANT_LAST];
    end
    if (adv && fwd_valid && meta_r[FWD_LAST].i16) begin
      for (int sub_y = 0; sub_y < 2; sub_y++) begin
        for (int sub_x = 0; sub_x < 2; sub_x++) begin
          dc_in_r[2*32'(meta_r[FWD_LAST].blk[1])+sub_y][2*32'(meta_r[FWD_LAST].blk[0])+sub_x]
              <= fwd_coef[4*sub_y][4*sub_x];
        end
      end
    end
  end

  alr_rec_dc u_dc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(dc_start_r),
      .i_zero (i16_meta_r.zero),
      .i_split(i16_meta_r.split),
      .i_dc   (dc_in_r),
      .o_valid(dc_valid),
      .o_level(dc_level),
      .o_dcy  (dc_dcy)
  );

  // output stage
  assign out_valid_r = valid_r[STAGES-1];

  always_comb begin
    out_meta           = '0;
    out_meta.id        = meta_r[STAGES-1].id;
    out_meta.final_run = meta_r[STAGES-1].final_run;
    out_meta.cand      = meta_r[STAGES-1].cand;
    out_meta.tag       = meta_r[STAGES-1].tag;
    out_meta.blk       = meta_r[STAGES-1].blk;
    out_meta.i16       = meta_r[STAGES-1].i16;
    out_meta.mode      = meta_r[STAGES-1].mode;
    out_meta.slot      = meta_r[STAGES-1].slot;
    out_meta.nbr       = meta_r[STAGES-1].nbr;
  end

  assign out_level = level_r[STAGES-FRONT-1];

  localparam int unsigned ENTRIES = OUT_ENTRIES;

  // entries
  logic        [  ENTRIES-1:0]                                   ent_valid_r;
  logic        [  ENTRIES-1:0]                                   ent_queued_r;
  out_meta_t   [  ENTRIES-1:0]                                   ent_meta_r;
  logic        [  ENTRIES-1:0][            7:0][COEF_WORD_W-1:0] ent_words_r;
  blk_pix_t    [  ENTRIES-1:0]                                   ent_recon_r;
  logic        [  ENTRIES-1:0]                                   ent_nonzero_r;
  logic        [  ENTRIES-1:0][    ENTRIES-1:0]                  older_r;
  logic        [  ENTRIES-1:0]                                   ent_drop;
  logic        [  ENTRIES-1:0]                                   ent_ready;
  logic        [  ENTRIES-1:0]                                   ent_pick;
  logic        [  ENTRIES-1:0]                                   ent_free;
  logic        [  ENTRIES-1:0]                                   ent_last;
  logic        [  ENTRIES-1:0]                                   take_onehot;
  logic        [  ENTRY_W-1:0]                                   take_index;
  logic        [  ENTRY_W-1:0]                                   pick_index;

  // incoming result
  logic                                                          out_decided;
  logic                                                          space;
  logic                                                          take;
  logic        [          7:0][COEF_WORD_W-1:0]                  out_words;
  logic                                                          out_nonzero;

  // commit
  logic                                                          commit;
  blk_pix_t                                                      commit_recon;
  logic                                                          commit_direct;
  logic        [  ENTRY_W-1:0]                                   commit_index;
  logic        [    TAG_W-1:0]                                   commit_tag;
  logic        [          1:0]                                   commit_blk;
  logic                                                          commit_i16;
  logic        [I8_MODE_W-1:0]                                   commit_mode;
  nbr_wr_req_t                                                   commit_nbr;
  logic                                                          commit_nonzero;
  logic                                                          out_last;
  logic                                                          commit_last;
  pix8_t                                                         commit_right;
  pix8_t                                                         commit_bottom;

  // writer queue of entry indexes in commit order
  logic        [  ENTRIES-1:0][    ENTRY_W-1:0]                  order_r;
  logic        [  ENTRY_W-1:0]                                   order_head_r;
  logic        [  ENTRY_W-1:0]                                   order_tail_r;
  logic        [          2:0]                                   wr_count_r;
  logic                                                          wr_active;
  logic        [  ENTRY_W-1:0]                                   wr_index;
  logic                                                          wr_finish;
  logic                                                          wr_written;

  // top-line commit
  logic                                                          nbr_valid_r;
  pix8_t       [     TAGS-1:0]                                   low_half_r;
  pix8_t       [     TAGS-1:0]                                   high_half_r;
  logic        [     TAGS-1:0][  I8_MODE_W-1:0]                  mode2_r;
  logic        [     TAGS-1:0][  I8_MODE_W-1:0]                  mode3_r;

  logic                                                          done_valid_r;
  rec_done_t                                                     done_r;

  function automatic logic [ENTRY_W-1:0] wrap_next(input logic [ENTRY_W-1:0] index);
    return (32'(index) == ENTRIES - 1) ? '0 : index + 1'b1;
  endfunction

  // incoming result, dropped once a later run of its block has been accepted
  assign superseded  = latest_id_r[out_meta.tag][out_meta.blk] != out_meta.id;
  assign out_decided = out_meta.final_run || decided_r[out_meta.tag][out_meta.blk];
  assign space       = |ent_free;
  assign take        = out_valid_r && !superseded && space;
  assign out_wait    = out_valid_r && !superseded && !(decided && space);

  // an undecided result moves into an entry, so the stage waits only while every entry is taken
  assign decided     = out_decided || space;

  always_comb begin
    take_onehot = '0;
    take_index  = '0;
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (ent_free[index]) begin
        take_index = ENTRY_W'(index);
      end
    end
    take_onehot[take_index] = take;
  end

  // levels in coefficient buffer order
  always_comb begin
    out_words   = '0;
    out_nonzero = 1'b0;
    for (int word = 0; word < 8; word++) begin
      for (int lane = 0; lane < LEVELS_PER_WORD; lane++) begin
        coef_t       level;
        int unsigned sub;
        int unsigned scan;
        int unsigned raster;
        sub  = 32'(word) / 2;
        scan = 8 * (32'(word) % 2) + 32'(lane);
        if (out_meta.i16) begin
          raster = ZIGZAG4[scan];
          if (scan == 0) begin
            level = meta_r[STAGES-1].dc_level[sub];
          end else begin
            level = out_level[4*(sub/2)+raster/4][4*(sub%2)+raster%4];
          end
        end else begin
          raster = ZIGZAG8[8*word+lane];
          level  = out_level[raster/8][raster%8];
        end
        out_words[word][LEVEL_W*lane+:LEVEL_W] = level;
      end
    end
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        if ((out_level[y][x] != '0) && !(out_meta.i16 && (y % 4 == 0) && (x % 4 == 0))) begin
          out_nonzero = 1'b1;
        end
      end
    end
  end

  // entry state
  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      logic [TAG_W-1:0] tag;
      logic [      1:0] blk;
      logic             held;
      tag = ent_meta_r[index].tag;
      blk = ent_meta_r[index].blk;
      held = ent_valid_r[index] && !ent_queued_r[index];
      ent_last[index] = blk == (ent_meta_r[index].i16 ? 2'd2 : 2'd3);
      ent_drop[index] = held && (latest_id_r[tag][blk] != ent_meta_r[index].id);
      ent_ready[index] = held && !ent_drop[index]
          && (ent_meta_r[index].final_run || decided_r[tag][blk])
          && (!ent_last[index] || !nbr_valid_r);
      ent_free[index] = !ent_valid_r[index] || ent_drop[index]
          || (wr_finish && (wr_index == ENTRY_W'(index)));
    end
  end

  // oldest ready entry commits
  always_comb begin
    ent_pick   = '0;
    pick_index = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      logic older_ready;
      older_ready = 1'b0;
      for (int other = 0; other < ENTRIES; other++) begin
        if ((other != index) && ent_ready[other] && older_r[other][index]) begin
          older_ready = 1'b1;
        end
      end
      ent_pick[index] = ent_ready[index] && !older_ready;
      if (ent_pick[index]) begin
        pick_index = ENTRY_W'(index);
      end
    end
  end

  // A decided result in the last stage commits on its way into an entry when no held entry
  // commits, which saves the cycle in the entry.
  assign out_last       = out_meta.blk == (out_meta.i16 ? 2'd2 : 2'd3);
  assign commit_direct  = take && out_decided && !(|ent_ready) && (!out_last || !nbr_valid_r);
  assign commit         = (|ent_ready) || commit_direct;
  assign commit_index   = commit_direct ? take_index : pick_index;
  assign commit_tag     = commit_direct ? out_meta.tag : ent_meta_r[pick_index].tag;
  assign commit_blk     = commit_direct ? out_meta.blk : ent_meta_r[pick_index].blk;
  assign commit_i16     = commit_direct ? out_meta.i16 : ent_meta_r[pick_index].i16;
  assign commit_mode    = commit_direct ? out_meta.mode : ent_meta_r[pick_index].mode;
  assign commit_nbr     = commit_direct ? out_meta.nbr : ent_meta_r[pick_index].nbr;
  assign commit_nonzero = commit_direct ? out_nonzero : ent_nonzero_r[pick_index];
  assign commit_recon   = commit_direct ? inv_recon : ent_recon_r[pick_index];
  assign commit_last    = commit_direct ? out_last : ent_last[pick_index];

  always_comb begin
    for (int pos = 0; pos < 8; pos++) begin
      commit_right[pos]  = commit_recon[pos][7];
      commit_bottom[pos] = commit_recon[7][pos];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ent_valid_r  <= '0;
      ent_queued_r <= '0;
      older_r      <= '0;
    end else begin
      for (int index = 0; index < ENTRIES; index++) begin
        if (ent_drop[index] || (wr_finish && (wr_index == ENTRY_W'(index)))) begin
          ent_valid_r[index] <= 1'b0;
        end
        if (ent_pick[index]) begin
          ent_queued_r[index] <= 1'b1;
        end
        if (take_onehot[index]) begin
          ent_valid_r[index]  <= 1'b1;
          ent_queued_r[index] <= commit_direct;
          for (int other = 0; other < ENTRIES; other++) begin
            older_r[index][other] <= 1'b0;
            older_r[other][index] <= (other != index) && ent_valid_r[other] && !ent_free[other];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < ENTRIES; index++) begin
      if (take_onehot[index]) begin
        ent_meta_r[index]    <= out_meta;
        ent_words_r[index]   <= out_words;
        ent_recon_r[index]   <= inv_recon;
        ent_nonzero_r[index] <= out_nonzero;
      end
    end
  end

  // coefficient writer
  assign wr_active  = order_count_r != '0;
  assign wr_index   = order_r[order_head_r];
  assign wr_finish  = wr_active && (wr_count_r == 3'd7);
  assign wr_written = wr_finish && ent_last[wr_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      order_head_r  <= '0;
      order_tail_r  <= '0;
      order_count_r <= '0;
      wr_count_r    <= '0;
    end else begin
      if (commit) begin
        order_tail_r <= wrap_next(order_tail_r);
      end
      if (wr_finish) begin
        order_head_r <= wrap_next(order_head_r);
      end
      order_count_r <= order_count_r + (ENTRY_W + 1)'(commit) - (ENTRY_W + 1)'(wr_finish);
      if (wr_active) begin
        wr_count_r <= wr_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      order_r[order_tail_r] <= commit_index;
    end
  end

  assign o_coef_wr_valid = wr_active;
  assign o_coef_wr_slot = ent_meta_r[wr_index].slot;
  assign o_coef_wr_word = {ent_meta_r[wr_index].blk, wr_count_r};
  assign o_coef_wr_data = ent_words_r[wr_index][wr_count_r];

  // reconstruction rows leave beside the words, so they precede the written report
  assign o_recon_wr_valid = wr_active;
  assign o_recon_wr_slot = ent_meta_r[wr_index].slot;
  assign o_recon_wr_row = {ent_meta_r[wr_index].blk[1], wr_count_r};
  assign o_recon_wr_mask = ent_meta_r[wr_index].blk[0]
      ? {{(LINE_BYTES / 2) {1'b1}}, {(LINE_BYTES / 2) {1'b0}}}
      : {{(LINE_BYTES / 2) {1'b0}}, {(LINE_BYTES / 2) {1'b1}}};
  assign o_recon_wr_data = {ent_recon_r[wr_index][wr_count_r], ent_recon_r[wr_index][wr_count_r]};

  // top-line commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      nbr_valid_r <= 1'b0;
    end else if (commit && commit_last) begin
      nbr_valid_r <= 1'b1;
    end else if (i_nbr_wr_ready) begin
      nbr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit && (commit_blk == 2'd2)) begin
      low_half_r[commit_tag] <= commit_bottom;
      mode2_r[commit_tag]    <= commit_mode;
    end
    if (commit && (commit_blk == 2'd3)) begin
      high_half_r[commit_tag] <= commit_bottom;
      mode3_r[commit_tag]     <= commit_mode;
    end
    if (commit && commit_last) begin
      o_nbr_wr_req         <= commit_nbr;
      o_nbr_wr_syntax.i8x8 <= !commit_i16;
      if (commit_i16) begin
        o_nbr_wr_data         <= {high_half_r[commit_tag], commit_bottom};
        o_nbr_wr_syntax.mode2 <= commit_mode;
        o_nbr_wr_syntax.mode3 <= mode3_r[commit_tag];
      end else begin
        o_nbr_wr_data         <= {commit_bottom, low_half_r[commit_tag]};
        o_nbr_wr_syntax.mode2 <= mode2_r[commit_tag];
        o_nbr_wr_syntax.mode3 <= commit_mode;
      end
    end
  end

  assign o_nbr_wr_valid = nbr_valid_r;

  // commit and written reports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= commit || wr_written;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit || wr_written) begin
      done_r.commit      <= commit;
      done_r.tag         <= commit_tag;
      done_r.blk         <= commit_blk;
      done_r.nonzero     <= commit_nonzero;
      done_r.right       <= commit_right;
      done_r.bottom      <= commit_bottom;
      done_r.written     <= wr_written;
      done_r.written_tag <= ent_meta_r[wr_index].tag;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;

  // a held entry needs the clock only once its decision or a later run has arrived
  assign out_idle = (ent_valid_r == '0) && !nbr_valid_r && !done_valid_r;
  assign out_active = wr_active || done_valid_r || take || (|ent_ready) || (|ent_drop)
      || (nbr_valid_r && i_nbr_wr_ready);


  assign adv = !out_wait;

  // activity, where a result held for its decision keeps the clock off until the decision arrives
  assign o_idle = (valid_r == '0) && out_idle && (i16_state_r == I16_IDLE) && !dc_start_r;
  assign o_busy = i_blk_valid || (valid_r != '0) || (i16_state_r != I16_IDLE) || dc_start_r
      || out_active;

`ifndef SYNTHESIS
  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(
      i_blk
  ))
  else $error("block offer changed while stalled");

  a_i16_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_fire && i_blk.i16 |-> i_blk.final_run)
  else $error("intra 16x16 quadrant offered as a candidate");

  a_inject_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) injecting |-> !valid_r[QUANT_LAST])
  else $error("intra 16x16 injection met a block in the quantizer");

  a_dc_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dc_start_r |-> !dc_ready_r)
  else $error("second dc transform before the first was used");

  a_quant_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quant_valid == valid_r[QUANT_LAST])
  else $error("quantizer valid out of step");

  a_inv_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_valid == valid_r[STAGES-1])
  else $error("inverse transform valid out of step");

  a_second_pass_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_pre_i16 |-> !(valid_r[QUANT_LAST-1] && !meta_r[QUANT_LAST-1].i16))
  else $error("a block met the second-pass constants of the dequantizer");

  a_nbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_nbr_wr_valid && !i_nbr_wr_ready |=> o_nbr_wr_valid && $stable(
      o_nbr_wr_req
  ))
  else $error("top-line commit changed while stalled");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count_r) <= ENTRIES)
  else $error("writer queue past its entries");

  // rank of the latest run of each block
  logic [TAGS-1:0][3:0][1:0] last_cand_r;

  always_ff @(posedge i_clk) begin
    if (run_fire) begin
      last_cand_r[i_blk.tag][i_blk.blk] <= i_blk.cand;
    end
  end

  a_decision_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    commit_fire |-> (i_blk.cand == last_cand_r[i_blk.tag][i_blk.blk]))
  else $error("decision for tag %0d block %0d names an earlier run", i_blk.tag, i_blk.blk);

  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> commit_direct ? !superseded && out_decided
        : (latest_id_r[commit_tag][commit_blk] == ent_meta_r[pick_index].id)
          && (ent_meta_r[pick_index].final_run || decided_r[commit_tag][commit_blk]))
  else $error("commit of a superseded or undecided run");

  a_pick_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ent_pick))
  else $error("two entries committed at once");

  // blocks of each tag whose reconstruction rows are complete
  logic [TAGS-1:0][3:0] recon_blocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      recon_blocks_r <= '0;
    end else if (wr_written) begin
      recon_blocks_r[ent_meta_r[wr_index].tag] <= '0;
    end else if (wr_finish) begin
      recon_blocks_r[ent_meta_r[wr_index].tag][ent_meta_r[wr_index].blk] <= 1'b1;
    end
  end

  a_recon_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    wr_finish |-> !recon_blocks_r[ent_meta_r[wr_index].tag][ent_meta_r[wr_index].blk])
  else $error("reconstruction of a block written twice");

  a_recon_before_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    wr_written |-> ((recon_blocks_r[ent_meta_r[wr_index].tag]
        | (4'b1 << ent_meta_r[wr_index].blk)) == 4'hf))
  else $error("written report before all reconstruction rows of its macroblock");

`endif

endmodule
