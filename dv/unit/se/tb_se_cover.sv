module tb_se_cover
  import alr_pkg::*;
  import alr_se_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_flush,
    input logic  i_step_valid,
    input logic  i_step_ready,
    input step_t i_step
);

  logic [          1:0] position;
  logic                 left_edge;
  logic                 after_pcm;
  logic                 pcm_seen;
  logic [MB_ADDR_W-1:0] pcm_address;

  localparam logic [1:0] MIDDLE = 2'd0;
  localparam logic [1:0] FIRST = 2'd1;
  localparam logic [1:0] LAST = 2'd2;
  localparam logic [1:0] ALONE = 2'd3;

  // macroblocks sent as I_PCM by their place in the slice
  covergroup cg_se_pcm;
    cp_position: coverpoint position {
      bins middle = {MIDDLE}; bins first = {FIRST}; bins last = {LAST}; bins alone = {ALONE};
    }
    cp_left_edge: coverpoint left_edge {bins interior = {1'b0}; bins left_edge = {1'b1};}
    cp_after_pcm: coverpoint after_pcm {bins after_coded = {1'b0}; bins after_pcm = {1'b1};}
  endgroup

  cg_se_pcm pcm_cover = new();

  // a converted macroblock is sequenced again, with the flag on its header step
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pcm_seen <= 1'b0;
    end else if (i_step_valid && i_step_ready && i_step.kind == STEP_HEADER && i_step.pcm) begin
      position = {i_step.luma.pos.last_in_slice, i_step.luma.pos.first_in_slice};
      left_edge = i_step.luma.pos.mb_x == 0;
      after_pcm = pcm_seen && !i_step.luma.pos.first_in_slice
          && (pcm_address + 1'b1 == i_step.luma.pos.mb_addr);
      pcm_cover.sample();
      pcm_seen    <= 1'b1;
      pcm_address <= i_step.luma.pos.mb_addr;
    end
  end

endmodule

bind alr_se tb_se_cover u_se_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_step_valid(step_valid),
    .i_step_ready(step_ready),
    .i_step      (step)
);
