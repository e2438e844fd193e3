module alr_cd
  import alr_pkg::*;
  import alr_cd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    output logic                         o_idle,
    output logic                         o_busy,
    input  job_t         [JOB_SLOTS-1:0] i_jobs,
    input  logic                         i_row_valid,
    output logic                         o_row_ready,
    input  row_token_t                   i_row_token,
    output logic                         o_rb_valid,
    input  logic                         i_rb_ready,
    output rowbuf_addr_t                 o_rb_addr,
    input  logic                         i_rb_data_valid,
    input  logic         [   WORD_W-1:0] i_rb_data,
    output logic                         o_row_release,
    output logic                         o_nbr_valid,
    input  logic                         i_nbr_ready,
    output nbr_rd_req_t                  o_nbr_req,
    input  logic                         i_nbr_data_valid,
    input  logic         [   WORD_W-1:0] i_nbr_data,
    output logic                         o_mb_valid,
    input  logic                         i_mb_ready,
    output cd_mb_t                       o_mb
);

  // halves
  logic     [   HALVES-1:0]                             half_loaded;
  logic     [   HALVES-1:0]                             half_ready;
  logic     [   HALVES-1:0]                             half_release;
  mb_src_t  [   HALVES-1:0]                             src;
  line_t    [   HALVES-1:0]                             left;
  line_t    [   HALVES-1:0]                             top;
  line_t    [   HALVES-1:0]                             next;
  pix_t     [   HALVES-1:0]                             corner;
  mb_pos_t  [   HALVES-1:0]                             pos;
  logic     [   HALVES-1:0][ BLOCKS-1:0][BLK_SUM_W-1:0] blk_sum;
  mb_ref_t  [   HALVES-1:0]                             mb_ref;

  // block references
  logic     [     SETS-1:0]                             set_full;
  logic     [     SETS-1:0]                             set_release;
  blk_ref_t [     SETS-1:0]                             set;

  // engine results
  logic                                                 credit;
  logic                                                 mb_start;
  mb_pos_t                                              engine_pos;
  logic                                                 blk_valid;
  logic     [          1:0]                             blk;
  logic     [ I8_MODES-1:0][ SAD8_W-1:0]                sad8;
  logic     [ I8_MODES-1:0]                             modes8;
  logic                                                 sums_valid;
  logic     [I16_MODES-1:0][SAD16_W-1:0]                sad16;
  logic     [    ACT_W-1:0]                             activity;
  logic                                                 rank_valid;
  rank_t                                                rank;

  logic                                                 load_idle;
  logic                                                 mbprep_idle;
  logic                                                 blkprep_idle;
  logic                                                 engine_idle;
  logic                                                 decide_idle;
  logic                                                 load_busy;
  logic                                                 mbprep_busy;
  logic                                                 blkprep_busy;
  logic                                                 engine_busy;
  logic                                                 rank_busy;
  logic                                                 decide_busy;

  alr_cd_load u_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_jobs          (i_jobs),
      .i_row_valid     (i_row_valid),
      .o_row_ready     (o_row_ready),
      .i_row_token     (i_row_token),
      .o_rb_valid      (o_rb_valid),
      .i_rb_ready      (i_rb_ready),
      .o_rb_addr       (o_rb_addr),
      .i_rb_data_valid (i_rb_data_valid),
      .i_rb_data       (i_rb_data),
      .o_row_release   (o_row_release),
      .o_nbr_valid     (o_nbr_valid),
      .i_nbr_ready     (i_nbr_ready),
      .o_nbr_req       (o_nbr_req),
      .i_nbr_data_valid(i_nbr_data_valid),
      .i_nbr_data      (i_nbr_data),
      .i_half_release  (half_release),
      .o_half_loaded   (half_loaded),
      .o_src           (src),
      .o_left          (left),
      .o_top           (top),
      .o_next          (next),
      .o_corner        (corner),
      .o_pos           (pos),
      .o_blk_sum       (blk_sum),
      .o_idle          (load_idle),
      .o_busy          (load_busy)
  );

  alr_cd_mbprep u_mbprep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_half_loaded (half_loaded),
      .i_half_release(half_release),
      .i_left        (left),
      .i_top         (top),
      .i_corner      (corner),
      .i_pos         (pos),
      .o_half_ready  (half_ready),
      .o_mb_ref      (mb_ref),
      .o_idle        (mbprep_idle),
      .o_busy        (mbprep_busy)
  );

  alr_cd_blkprep u_blkprep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_half_loaded(half_loaded),
      .i_src        (src),
      .i_left       (left),
      .i_top        (top),
      .i_next       (next),
      .i_corner     (corner),
      .i_pos        (pos),
      .i_set_release(set_release),
      .o_set_full   (set_full),
      .o_set        (set),
      .o_idle       (blkprep_idle),
      .o_busy       (blkprep_busy)
  );

  alr_cd_engine u_engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_half_loaded (half_loaded),
      .i_half_ready  (half_ready),
      .i_src         (src),
      .i_left        (left),
      .i_top         (top),
      .i_pos         (pos),
      .i_blk_sum     (blk_sum),
      .i_mb_ref      (mb_ref),
      .i_set_full    (set_full),
      .i_set         (set),
      .i_credit      (credit),
      .o_half_release(half_release),
      .o_set_release (set_release),
      .o_mb_start    (mb_start),
      .o_pos         (engine_pos),
      .o_blk_valid   (blk_valid),
      .o_blk         (blk),
      .o_sad8        (sad8),
      .o_modes       (modes8),
      .o_mb_valid    (sums_valid),
      .o_sad16       (sad16),
      .o_activity    (activity),
      .o_idle        (engine_idle),
      .o_busy        (engine_busy)
  );

  alr_cd_rank u_rank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(blk_valid),
      .i_blk  (blk),
      .i_sad  (sad8),
      .i_modes(modes8),
      .o_valid(rank_valid),
      .o_rank (rank),
      .o_busy (rank_busy)
  );

  alr_cd_decide u_decide (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_jobs      (i_jobs),
      .i_mb_start  (mb_start),
      .i_pos       (engine_pos),
      .i_rank_valid(rank_valid),
      .i_rank      (rank),
      .i_mb_valid  (sums_valid),
      .i_sad16     (sad16),
      .i_activity  (activity),
      .o_credit    (credit),
      .o_mb_valid  (o_mb_valid),
      .i_mb_ready  (i_mb_ready),
      .o_mb        (o_mb),
      .o_idle      (decide_idle),
      .o_busy      (decide_busy)
  );

  assign o_idle = load_idle && mbprep_idle && blkprep_idle && engine_idle && !rank_busy
                  && decide_idle;
  assign o_busy = load_busy || mbprep_busy || blkprep_busy || engine_busy || rank_busy
                  || decide_busy;

`ifndef SYNTHESIS
  logic [3:0] rows_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rows_held_r <= '0;
    end else if (i_row_valid && o_row_ready && !o_row_release) begin
      rows_held_r <= rows_held_r + 1'b1;
    end else if (o_row_release && !(i_row_valid && o_row_ready)) begin
      rows_held_r <= rows_held_r - 1'b1;
    end
  end

  a_row_token_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row_token
  ))
  else $error("row token changed while stalled");

  a_release_per_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_row_release |-> (rows_held_r != '0))
  else $error("row released that was never taken");

  a_release_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_row_release |=> !o_row_release)
  else $error("row release longer than one cycle");

  a_release_clocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_row_release |-> mbprep_busy)
  else $error("row release in a cycle without a clock");

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_idle |-> !o_mb_valid && !o_rb_valid && !o_nbr_valid)
  else $error("idle while a request is pending");
`endif

endmodule
