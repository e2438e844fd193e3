module tb_rc_cover
  import alr_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_flush,
    input job_t     [JOB_SLOTS-1:0] i_jobs,
    input logic                     i_mb_valid,
    input logic                     i_mb_ready,
    input loop_mb_t                 i_mb
);

  logic       reduced_seen;
  logic [1:0] row;
  logic       rate_control;
  logic       slice_first;

  // the first reduced macroblock of a frame
  covergroup cg_rc_cap;
    cp_row: coverpoint row {bins first = {0}; bins second = {1}; bins later = {2};}
    cp_mode: coverpoint rate_control {bins fixed_qp = {1'b0}; bins target_bits = {1'b1};}
    cp_slice_first: coverpoint slice_first {bins interior = {1'b0}; bins first = {1'b1};}
    x_row_mode: cross cp_row, cp_mode;
  endgroup

  cg_rc_cap cap_cover = new();

  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reduced_seen <= 1'b0;
    end else if (i_mb_valid && i_mb_ready) begin
      if (i_mb.reduced && !reduced_seen) begin
        row          = (i_mb.cd.pos.mb_y > 2) ? 2'd2 : 2'(i_mb.cd.pos.mb_y);
        rate_control = i_jobs[i_mb.cd.pos.job].rc_enable;
        slice_first  = i_mb.cd.pos.first_in_slice;
        cap_cover.sample();
      end
      reduced_seen <= i_mb.cd.pos.last_in_frame ? 1'b0 : (reduced_seen || i_mb.reduced);
    end
  end

endmodule

bind alr_rc tb_rc_cover u_rc_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_flush   (i_flush),
    .i_jobs    (i_jobs),
    .i_mb_valid(o_fd_valid),
    .i_mb_ready(i_fd_ready),
    .i_mb      (o_mb)
);
