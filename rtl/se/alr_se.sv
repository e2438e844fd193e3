module alr_se
  import alr_pkg::*;
  import alr_se_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 7680
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    output logic                 o_idle,
    output logic                 o_busy,
    input  job_t [JOB_SLOTS-1:0] i_jobs,

    // coefficient buffer writers
    output logic            [ COEF_SLOTS-1:0] o_luma_slot_free,
    output logic            [ COEF_SLOTS-1:0] o_chroma_slot_free,
    input  logic                              i_luma_wr_valid,
    input  logic            [COEF_SLOT_W-1:0] i_luma_wr_slot,
    input  logic            [            4:0] i_luma_wr_word,
    input  logic            [COEF_WORD_W-1:0] i_luma_wr_data,
    input  logic                              i_luma_info_valid,
    input  logic            [COEF_SLOT_W-1:0] i_luma_info_slot,
    input  mb_luma_info_t                     i_luma_info,
    input  logic                              i_chroma_wr_valid,
    input  logic            [COEF_SLOT_W-1:0] i_chroma_wr_slot,
    input  logic            [            3:0] i_chroma_wr_word,
    input  logic            [COEF_WORD_W-1:0] i_chroma_wr_data,
    input  logic                              i_chroma_info_valid,
    input  logic            [COEF_SLOT_W-1:0] i_chroma_info_slot,
    input  mb_chroma_info_t                   i_chroma_info,

    // reconstruction of each slot, the I_PCM samples
    input logic                   i_recon_luma_wr_valid,
    input logic [COEF_SLOT_W-1:0] i_recon_luma_wr_slot,
    input logic [            3:0] i_recon_luma_wr_row,
    input logic [ LINE_BYTES-1:0] i_recon_luma_wr_mask,
    input logic [COEF_WORD_W-1:0] i_recon_luma_wr_data,
    input logic                   i_recon_chroma_wr_valid,
    input logic [COEF_SLOT_W-1:0] i_recon_chroma_wr_slot,
    input logic [            2:0] i_recon_chroma_wr_row,
    input logic [ LINE_BYTES-1:0] i_recon_chroma_wr_mask,
    input logic [COEF_WORD_W-1:0] i_recon_chroma_wr_data,

    // verdict of the coder on each macroblock, and its long outstanding run
    input logic i_verdict_valid,
    input logic i_verdict_pcm,
    input logic i_run_long,

    // regular channel
    output logic                            o_reg_valid,
    input  logic                            i_reg_ready,
    output logic       [REG_LANE_CNT_W-1:0] o_reg_count,
    output reg_entry_t [     REG_LANES-1:0] o_reg_entries,

    // bypass channel
    output logic                      o_byp_valid,
    input  logic                      i_byp_ready,
    output logic [BYP_LANE_CNT_W-1:0] o_byp_count,
    output logic [     BYP_LANES-1:0] o_byp_bins
);

  localparam int unsigned ITEM_FIFO_DEPTH = 2;
  localparam int unsigned ITEM_LOW_W = ITEM_W / 2;
  localparam int unsigned ITEM_HIGH_W = ITEM_W - ITEM_LOW_W;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_FIFO_DEPTH + 1);

  // verdicts
  logic                                     abort;
  logic            [ COEF_SLOT_W-1:0]       abort_slot;
  logic                                     resolve;
  logic            [ COEF_SLOT_W-1:0]       resolve_slot;
  logic                                     barrier_release;
  logic                                     end_hold;
  logic                                     end_pass;
  logic            [ COEF_SLOT_W-1:0]       end_slot;
  logic                                     mb_end;
  logic                                     mb_unsafe;
  logic                                     mb_end_taken;
  logic                                     verdict_busy;
  logic                                     verdict_idle;
  logic            [ COEF_SLOT_W-1:0]       pcm_slot;
  logic            [ RECON_ROW_W-1:0]       pcm_row_index;
  logic            [ COEF_WORD_W-1:0]       pcm_row;
  logic                                     item_drop;

  // sequencer
  logic                                     seq_busy;
  logic                                     seq_idle;
  logic            [ COEF_SLOT_W-1:0]       info_slot;
  logic                                     info_ready;
  mb_luma_info_t                            luma_info;
  mb_chroma_info_t                          chroma_info;
  logic                                     step_valid;
  logic                                     step_ready;
  step_t                                    step;

  // reader
  logic                                     read_busy;
  logic                                     read_idle;
  logic            [ COEF_SLOT_W-1:0]       group_slot;
  group_e                                   group_sel;
  logic            [ BLOCK_COEFS-1:0][15:0] group;
  logic                                     release_slot;
  logic            [ COEF_SLOT_W-1:0]       release_index;
  logic                                     any_full;
  logic                                     raw_valid;
  logic                                     raw_ready;
  raw_item_t                                raw_item;

  // preparation and item fifo
  logic                                     prep_busy;
  logic                                     prep_idle;
  logic                                     prep_valid;
  logic                                     prep_ready;
  logic                                     prep_push;
  item_t                                    prep_item;
  logic                                     item_valid;
  logic                                     item_pop;
  logic            [      ITEM_W-1:0]       item_data;
  logic                                     low_ready;
  logic                                     low_valid;
  logic            [ITEM_COUNT_W-1:0]       item_count;
  logic                                     high_ready;
  logic                                     high_valid;
  logic            [ITEM_COUNT_W-1:0]       high_count;

  // generator and queues
  logic                                     gen_busy;
  logic                                     gen_idle;
  logic                                     chunk_valid;
  logic                                     byp_valid;
  reg_chunk_t                               reg_chunk;
  byp_chunk_t                               byp_chunk;
  logic                                     reg_room;
  logic                                     info_room;
  logic                                     byp_room;
  logic                                     reg_busy;
  logic                                     reg_idle;
  logic                                     byp_busy;
  logic                                     byp_idle;

  alr_se_coef_buf u_coef_buf (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_flush                (i_flush),
      .o_luma_slot_free       (o_luma_slot_free),
      .o_chroma_slot_free     (o_chroma_slot_free),
      .i_luma_wr_valid        (i_luma_wr_valid),
      .i_luma_wr_slot         (i_luma_wr_slot),
      .i_luma_wr_word         (i_luma_wr_word),
      .i_luma_wr_data         (i_luma_wr_data),
      .i_luma_info_valid      (i_luma_info_valid),
      .i_luma_info_slot       (i_luma_info_slot),
      .i_luma_info            (i_luma_info),
      .i_chroma_wr_valid      (i_chroma_wr_valid),
      .i_chroma_wr_slot       (i_chroma_wr_slot),
      .i_chroma_wr_word       (i_chroma_wr_word),
      .i_chroma_wr_data       (i_chroma_wr_data),
      .i_chroma_info_valid    (i_chroma_info_valid),
      .i_chroma_info_slot     (i_chroma_info_slot),
      .i_chroma_info          (i_chroma_info),
      .i_recon_luma_wr_valid  (i_recon_luma_wr_valid),
      .i_recon_luma_wr_slot   (i_recon_luma_wr_slot),
      .i_recon_luma_wr_row    (i_recon_luma_wr_row),
      .i_recon_luma_wr_mask   (i_recon_luma_wr_mask),
      .i_recon_luma_wr_data   (i_recon_luma_wr_data),
      .i_recon_chroma_wr_valid(i_recon_chroma_wr_valid),
      .i_recon_chroma_wr_slot (i_recon_chroma_wr_slot),
      .i_recon_chroma_wr_row  (i_recon_chroma_wr_row),
      .i_recon_chroma_wr_mask (i_recon_chroma_wr_mask),
      .i_recon_chroma_wr_data (i_recon_chroma_wr_data),
      .i_abort                (abort),
      .i_resolve              (resolve),
      .i_resolve_slot         (resolve_slot),
      .i_pcm_slot             (pcm_slot),
      .i_pcm_row              (pcm_row_index),
      .o_pcm_row              (pcm_row),
      .i_info_slot            (info_slot),
      .o_info_ready           (info_ready),
      .o_luma_info            (luma_info),
      .o_chroma_info          (chroma_info),
      .i_group_slot           (group_slot),
      .i_group                (group_sel),
      .o_group                (group),
      .i_release              (release_slot),
      .i_release_slot         (release_index),
      .o_any_full             (any_full)
  );

  alr_se_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_jobs        (i_jobs),
      .i_restart     (abort),
      .i_restart_slot(abort_slot),
      .o_info_slot   (info_slot),
      .i_info_ready  (info_ready),
      .i_luma_info   (luma_info),
      .i_chroma_info (chroma_info),
      .o_step_valid  (step_valid),
      .i_step_ready  (step_ready),
      .o_step        (step),
      .o_busy        (seq_busy),
      .o_idle        (seq_idle)
  );

  alr_se_read #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_abort       (abort),
      .i_abort_slot  (abort_slot),
      .i_end_hold    (end_hold),
      .o_end_pass    (end_pass),
      .o_end_slot    (end_slot),
      .i_step_valid  (step_valid),
      .o_step_ready  (step_ready),
      .i_step        (step),
      .o_group_slot  (group_slot),
      .o_group       (group_sel),
      .i_group       (group),
      .o_release     (release_slot),
      .o_release_slot(release_index),
      .o_item_valid  (raw_valid),
      .i_item_ready  (raw_ready),
      .o_item        (raw_item),
      .o_busy        (read_busy),
      .o_idle        (read_idle)
  );

  alr_se_prep u_prep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (item_drop),
      .i_item_valid(raw_valid),
      .o_item_ready(raw_ready),
      .i_item      (raw_item),
      .o_item_valid(prep_valid),
      .i_item_ready(prep_ready),
      .o_item      (prep_item),
      .o_busy      (prep_busy),
      .o_idle      (prep_idle)
  );

  // the fifos keep the generator's pop off the ready path of the stages above. the item is split
  // over two fifos that move together, because synthesis refuses one array of 6,384 bits.
  assign item_drop  = i_flush || abort;
  assign prep_ready = low_ready && high_ready;
  assign prep_push  = prep_valid && prep_ready;
  assign item_valid = low_valid && high_valid;

  alr_fifo #(
      .WIDTH(ITEM_LOW_W),
      .DEPTH(ITEM_FIFO_DEPTH)
  ) u_item_fifo_low (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(item_drop),
      .i_valid(prep_push),
      .o_ready(low_ready),
      .i_data (prep_item[ITEM_LOW_W-1:0]),
      .o_valid(low_valid),
      .i_ready(item_pop),
      .o_data (item_data[ITEM_LOW_W-1:0]),
      .o_count(item_count)
  );

  alr_fifo #(
      .WIDTH(ITEM_HIGH_W),
      .DEPTH(ITEM_FIFO_DEPTH)
  ) u_item_fifo_high (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(item_drop),
      .i_valid(prep_push),
      .o_ready(high_ready),
      .i_data (prep_item[ITEM_W-1:ITEM_LOW_W]),
      .o_valid(high_valid),
      .i_ready(item_pop),
      .o_data (item_data[ITEM_W-1:ITEM_LOW_W]),
      .o_count(high_count)
  );

  alr_se_gen u_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_abort      (abort),
      .o_pcm_slot   (pcm_slot),
      .o_pcm_row    (pcm_row_index),
      .i_pcm_row    (pcm_row),
      .o_mb_end     (mb_end),
      .i_run_long   (i_run_long),
      .o_mb_unsafe  (mb_unsafe),
      .i_item_valid (item_valid),
      .o_item_pop   (item_pop),
      .i_item       (item_t'(item_data)),
      .i_reg_room   (reg_room),
      .i_byp_room   (byp_room),
      .i_info_room  (info_room),
      .o_chunk_valid(chunk_valid),
      .o_reg_chunk  (reg_chunk),
      .o_byp_valid  (byp_valid),
      .o_byp_chunk  (byp_chunk),
      .o_busy       (gen_busy),
      .o_idle       (gen_idle)
  );

  alr_se_reg_queue u_reg_queue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_abort          (abort),
      .i_barrier_release(barrier_release),
      .o_mb_end_taken   (mb_end_taken),
      .i_chunk_valid    (chunk_valid),
      .i_chunk          (reg_chunk),
      .o_room           (reg_room),
      .o_info_room      (info_room),
      .o_reg_valid      (o_reg_valid),
      .i_reg_ready      (i_reg_ready),
      .o_reg_count      (o_reg_count),
      .o_reg_entries    (o_reg_entries),
      .o_busy           (reg_busy),
      .o_idle           (reg_idle)
  );

  alr_se_byp_queue u_byp_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_abort      (abort),
      .i_chunk_valid(byp_valid),
      .i_chunk      (byp_chunk),
      .o_room       (byp_room),
      .o_byp_valid  (o_byp_valid),
      .i_byp_ready  (i_byp_ready),
      .o_byp_count  (o_byp_count),
      .o_byp_bins   (o_byp_bins),
      .o_busy       (byp_busy),
      .o_idle       (byp_idle)
  );

  alr_se_verdict u_verdict (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_verdict_valid  (i_verdict_valid),
      .i_verdict_pcm    (i_verdict_pcm),
      .i_end_pass       (end_pass),
      .i_end_slot       (end_slot),
      .i_mb_end         (mb_end),
      .i_mb_unsafe      (mb_unsafe),
      .i_mb_end_taken   (mb_end_taken),
      .o_end_hold       (end_hold),
      .o_abort          (abort),
      .o_abort_slot     (abort_slot),
      .o_resolve        (resolve),
      .o_resolve_slot   (resolve_slot),
      .o_barrier_release(barrier_release),
      .o_busy           (verdict_busy),
      .o_idle           (verdict_idle)
  );

  // clock only for a register update or a transfer taken. a transfer held for alr_cabac needs
  // no clock because its ready wakes the unit, and the item fifo moves only on a preparation
  // push or a generator pop, which the stage terms already hold.
  assign o_busy = i_luma_wr_valid || i_luma_info_valid || i_chroma_wr_valid
               || i_chroma_info_valid || i_recon_luma_wr_valid || i_recon_chroma_wr_valid
               || verdict_busy || seq_busy || read_busy || prep_busy || gen_busy || reg_busy
               || byp_busy;

  assign o_idle = !any_full && verdict_idle && seq_idle && read_idle && prep_idle
               && item_count == '0 && gen_idle && reg_idle && byp_idle;

`ifndef SYNTHESIS
  a_width_range :
  assert property (@(posedge i_clk) 1'b1 |-> (MAX_WIDTH >= 1920) && (MAX_WIDTH <= MAX_WIDTH_LIMIT)
    && (MAX_WIDTH % LINE_BYTES == 0))
  else $error("MAX_WIDTH %0d outside 1920 to %0d", MAX_WIDTH, MAX_WIDTH_LIMIT);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_idle |-> !o_reg_valid && !o_byp_valid)
  else $error("idle with a transfer offered");

  a_item_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) high_count == item_count)
  else $error("item fifo halves apart");

  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> o_idle || i_flush)
  else $error("not idle after a flush");
`endif

endmodule
