module alr_rec_dequant
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_rec_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_adv,
    input  logic                            i_pre_load,
    input  logic                            i_pre_small,
    input  qp_split_t                       i_pre_split,
    input  logic                            i_valid,
    input  blk_coef_t                       i_level,
    output logic                            o_valid,
    output blk_coef_t                       o_level,
    output logic      [7:0][7:0][DEQ_W-1:0] o_deq
);

  localparam int unsigned SHIFT_W = 4;

  logic                    valid_r;
  logic [        5:0][5:0] scale_r;
  logic [        2:0]      round_r;
  logic [SHIFT_W-1:0]      left_r;
  logic [        1:0]      right_r;
  logic                    pre_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else if (i_adv) begin
      valid_r <= i_valid;
    end
  end

  // flat weights of 16 are folded into the shift, which rounds only for an 8x8 block below qp 12
  assign pre_up = i_pre_small || (i_pre_split.per >= 4'd2);

  always_ff @(posedge i_clk) begin
    if (i_pre_load) begin
      round_r <= pre_up ? 3'd0 : 3'd1 << (4'd1 - i_pre_split.per);
      left_r  <= i_pre_small ? i_pre_split.per : (pre_up ? i_pre_split.per - 4'd2 : 4'd0);
      right_r <= pre_up ? 2'd0 : 2'(4'd2 - i_pre_split.per);
      for (int cls = 0; cls < 6; cls++) begin
        scale_r[cls] <= i_pre_small ? V4_TABLE[i_pre_split.rem][CLASS4_OF8[cls]]
                                    : V8_TABLE[i_pre_split.rem][cls];
      end
    end
  end

  // scale and shift
  always_ff @(posedge i_clk) begin
    if (i_adv && i_valid) begin
      o_level <= i_level;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          logic signed [31:0] scaled;
          scaled = 32'(i_level[y][x]) * $signed({1'b0, scale_r[class8(y, x)]}) +
              $signed({29'd0, round_r});
          o_deq[y][x] <= DEQ_W'((scaled <<< left_r) >>> right_r);
        end
      end
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({valid_r, i_adv}))
  else $error("dequantizer valid unknown");
`endif

endmodule
