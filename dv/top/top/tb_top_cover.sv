module tb_top_cover
  import alr_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flush,
    input logic [UNIT_COUNT-1:0] i_unit_busy
);

  logic                  rst_n_r;
  logic                  flush_r;
  logic [UNIT_COUNT-1:0] busy_r;
  logic                  stop_reset;
  logic [UNIT_COUNT-1:0] stop_busy;

  // unit state at the start of an abort or a reset
  covergroup cg_top_stop;
    cp_event: coverpoint stop_reset {bins abort = {1'b0}; bins reset = {1'b1};}
    cp_fetch: coverpoint stop_busy[UNIT_FETCH] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_cd: coverpoint stop_busy[UNIT_CD] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_rc: coverpoint stop_busy[UNIT_RC] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_fd: coverpoint stop_busy[UNIT_FD] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_rec: coverpoint stop_busy[UNIT_REC] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_chroma: coverpoint stop_busy[UNIT_CHROMA] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_nbr: coverpoint stop_busy[UNIT_NBR] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_se: coverpoint stop_busy[UNIT_SE] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_cabac: coverpoint stop_busy[UNIT_CABAC] {bins idle = {1'b0}; bins busy = {1'b1};}
    cp_nal: coverpoint stop_busy[UNIT_NAL] {bins idle = {1'b0}; bins busy = {1'b1};}
    x_fetch: cross cp_event, cp_fetch;
    x_cd: cross cp_event, cp_cd;
    x_rc: cross cp_event, cp_rc;
    x_fd: cross cp_event, cp_fd;
    x_rec: cross cp_event, cp_rec;
    x_chroma: cross cp_event, cp_chroma;
    x_nbr: cross cp_event, cp_nbr;
    x_se: cross cp_event, cp_se;
    x_cabac: cross cp_event, cp_cabac;
    x_nal: cross cp_event, cp_nal;
  endgroup

  cg_top_stop stop_cover = new();

  // a reset is sampled with the states of the cycle before it
  always @(posedge i_clk) begin
    if (rst_n_r && !i_rst_n) begin
      stop_reset = 1'b1;
      stop_busy  = busy_r;
      stop_cover.sample();
    end else if (i_rst_n && i_flush && !flush_r) begin
      stop_reset = 1'b0;
      stop_busy  = i_unit_busy;
      stop_cover.sample();
    end
    rst_n_r <= i_rst_n;
    flush_r <= i_flush;
    busy_r  <= i_unit_busy;
  end

endmodule

bind alr_top tb_top_cover u_top_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (flush),
    .i_unit_busy(unit_busy)
);
