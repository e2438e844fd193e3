module alr_cabac_hpc
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
#(
    parameter int unsigned CONTEXTS = CTX_COUNT
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    output logic o_idle,
    output logic o_busy,

    input  logic            i_init_valid,
    output logic            o_init_ready,
    input  logic [QP_W-1:0] i_init_qp,

    input logic i_restore,
    input logic i_reinit,

    input  logic                          i_valid,
    output logic                          o_ready,
    input  logic     [REG_LANE_CNT_W-1:0] i_count,
    input  hpc_bin_t [         GROUP-1:0] i_bins,

    output logic                             o_valid,
    input  logic                             i_ready,
    output logic        [REG_LANE_CNT_W-1:0] o_count,
    output hpc_result_t [         GROUP-1:0] o_results
);

  logic                              start;
  logic                              init_busy;
  logic                              window_idle;
  logic                              range_idle;
  logic                              snap;
  logic                              group_first;

  logic       [GROUP-1:0][CTX_W-1:0] read_ctx;
  hpc_ctx_t   [GROUP-1:0]            read_state;
  logic       [GROUP-1:0]            write_valid;
  logic       [GROUP-1:0][CTX_W-1:0] write_ctx;
  hpc_ctx_t   [GROUP-1:0]            write_state;

  logic                              group_valid;
  logic                              group_ready;
  hpc_group_t                        group;

  assign o_idle       = window_idle && range_idle && !init_busy;
  assign o_busy       = i_valid || i_init_valid || !o_idle;
  assign o_init_ready = o_idle;
  assign start        = i_init_valid && o_init_ready;

  alr_cabac_hpc_ctx #(
      .CONTEXTS(CONTEXTS)
  ) u_ctx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_start      (start),
      .i_slice_qp   (i_init_qp),
      .i_snap       (snap),
      .i_restore    (i_restore),
      .o_init_busy  (init_busy),
      .i_read_ctx   (read_ctx),
      .o_read_state (read_state),
      .i_write_valid(write_valid),
      .i_write_ctx  (write_ctx),
      .i_write_state(write_state)
  );

  alr_cabac_hpc_window u_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush || i_restore),
      .i_hold       (init_busy),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_count      (i_count),
      .i_bins       (i_bins),
      .o_read_ctx   (read_ctx),
      .i_read_state (read_state),
      .o_write_valid(write_valid),
      .o_write_ctx  (write_ctx),
      .o_write_state(write_state),
      .o_group_valid(group_valid),
      .i_group_ready(group_ready),
      .o_group      (group),
      .o_group_first(group_first),
      .o_snap       (snap),
      .o_idle       (window_idle)
  );

  alr_cabac_hpc_range u_range (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_start      (start || i_reinit),
      .i_snap       (group_first),
      .i_restore    (i_restore),
      .i_group_valid(group_valid),
      .o_group_ready(group_ready),
      .i_group      (group),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_count      (o_count),
      .o_results    (o_results),
      .o_idle       (range_idle)
  );

`ifndef SYNTHESIS
  // a terminate bin of value 1 ends the slice, and the next bin follows a slice start
  logic ended_r;
  logic early_end;
  logic contexts_in_range;

  always_comb begin
    contexts_in_range = 1'b1;
    for (int lane = 0; lane < GROUP; lane++) begin
      contexts_in_range &= (lane >= 32'(i_count)) || (i_bins[lane].coding.kind == KIND_TERMINATE)
                        || (32'(i_bins[lane].coding.ctx) < CONTEXTS);
    end
  end

  always_comb begin
    early_end = 1'b0;
    for (int lane = 0; lane < GROUP; lane++) begin
      early_end |= (lane + 1 < 32'(i_count)) && (i_bins[lane].coding.kind == KIND_TERMINATE)
                && i_bins[lane].bin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || start || i_restore || i_reinit) begin
      ended_r <= 1'b0;
    end else if (i_valid && o_ready) begin
      ended_r <= ended_r || (i_bins[i_count-1'b1].coding.kind == KIND_TERMINATE
                             && i_bins[i_count-1'b1].bin);
    end
  end

  a_slice_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && o_ready |-> !ended_r && !early_end)
  else $error("bins offered after the terminate bin that ends the slice");

  a_bin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> contexts_in_range)
  else $error("ctxIdx beyond the context table");

  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_valid && o_ready)
  else $error("idle while a result is pending or input is refused");
`endif

endmodule
