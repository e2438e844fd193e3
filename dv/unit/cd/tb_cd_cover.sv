module tb_cd_cover
  import alr_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input job_t   [JOB_SLOTS-1:0] i_jobs,
    input logic                   i_mb_valid,
    input logic                   i_mb_ready,
    input cd_mb_t                 i_mb
);

  localparam int unsigned AVAILABLE = 1;
  localparam int unsigned FRAME_EDGE = 2;
  localparam int unsigned SLICE_EDGE = 4;

  int unsigned left;
  int unsigned top;
  int unsigned top_right;
  int unsigned top_left;

  // each neighbour as the design flags it, with the reason it may be missing
  covergroup cg_cd_neighbours;
    cp_left: coverpoint left {
      bins available = {AVAILABLE * 2 + 1};
      bins frame_edge = {FRAME_EDGE * 2};
      bins slice_edge = {SLICE_EDGE * 2};
    }
    cp_top: coverpoint top {
      bins available = {AVAILABLE * 2 + 1};
      bins frame_edge = {FRAME_EDGE * 2};
      bins slice_edge = {SLICE_EDGE * 2};
    }
    cp_top_right: coverpoint top_right {
      bins available = {AVAILABLE * 2 + 1};
      bins frame_edge = {FRAME_EDGE * 2};
      bins slice_edge = {SLICE_EDGE * 2};
    }
    cp_top_left: coverpoint top_left {
      bins available = {AVAILABLE * 2 + 1};
      bins frame_edge = {FRAME_EDGE * 2};
      bins slice_edge = {SLICE_EDGE * 2};
    }
  endgroup

  cg_cd_neighbours neighbour_cover = new();

  function automatic int unsigned reason(input int signed address, input int signed first,
                                         input bit outside, input logic flag);
    int unsigned why;
    if (outside) begin
      why = FRAME_EDGE;
    end else if (address < first) begin
      why = SLICE_EDGE;
    end else begin
      why = AVAILABLE;
    end
    return why * 2 + int'(flag);
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && i_mb_valid && i_mb_ready) begin
      int signed address;
      int signed width;
      int signed first;
      bit        first_column;
      bit        last_column;
      bit        first_row;

      address = int'(i_mb.pos.mb_addr);
      width = int'(i_jobs[i_mb.pos.job].width_mbs);
      first = address - address % int'(i_jobs[i_mb.pos.job].slice_mbs);
      first_column = i_mb.pos.mb_x == 0;
      last_column = int'(i_mb.pos.mb_x) == width - 1;
      first_row = i_mb.pos.mb_y == 0;
      left = reason(address - 1, first, first_column, i_mb.pos.avail_a);
      top = reason(address - width, first, first_row, i_mb.pos.avail_b);
      top_right = reason(address - width + 1, first, first_row || last_column, i_mb.pos.avail_c);
      top_left = reason(address - width - 1, first, first_row || first_column, i_mb.pos.avail_d);
      neighbour_cover.sample();
    end
  end

endmodule

bind alr_cd tb_cd_cover u_cd_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_jobs    (i_jobs),
    .i_mb_valid(o_mb_valid),
    .i_mb_ready(i_mb_ready),
    .i_mb      (o_mb)
);
