module alr_rec_quant
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_rec_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_adv,
    input  logic      i_pre_valid,
    input  logic      i_pre_small,
    input  qp_split_t i_pre_split,
    input  logic      i_valid,
    input  logic      i_zero,
    input  blk_coef_t i_coef,
    output logic      o_valid,
    output blk_coef_t o_level
);

  localparam int unsigned PROD_W = 31;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned OFFSET_W = 24;

  logic        [         1:0]       valid_r;
  logic        [         5:0][14:0] mf_r;
  logic        [ SHIFT_W-1:0]       shift_r;
  logic        [OFFSET_W-1:0]       up_r;
  logic        [OFFSET_W-1:0]       down_r;
  logic signed [  PROD_W-1:0]       prod_r     [8][8];
  logic        [ SHIFT_W-1:0]       shift_q_r;
  logic        [OFFSET_W-1:0]       up_q_r;
  logic        [OFFSET_W-1:0]       down_q_r;
  logic                             zero_r;
  logic        [ SHIFT_W-1:0]       pre_shift;
  logic        [OFFSET_W-1:0]       pre_offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (i_adv) begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  // constants of the next block, loaded one stage ahead so the multiply sees registers only
  assign pre_shift  = SHIFT_W'((i_pre_small ? 15 : 16) + 32'(i_pre_split.per));
  assign pre_offset = OFFSET_W'(THIRD_TABLE[32'(pre_shift)-Q_MIN]);

  always_ff @(posedge i_clk) begin
    if (i_adv && i_pre_valid) begin
      shift_r <= pre_shift;
      up_r    <= pre_offset;
      down_r  <= OFFSET_W'((32'd1 << pre_shift) - 32'd1) - pre_offset;
      for (int cls = 0; cls < 6; cls++) begin
        mf_r[cls] <= i_pre_small ? MF4_TABLE[i_pre_split.rem][CLASS4_OF8[cls]]
                                 : MF8_TABLE[i_pre_split.rem][cls];
      end
    end
  end

  // scale
  always_ff @(posedge i_clk) begin
    if (i_adv && i_valid) begin
      shift_q_r <= shift_r;
      up_q_r    <= up_r;
      down_q_r  <= down_r;
      zero_r    <= i_zero;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          prod_r[y][x] <= PROD_W'(i_coef[y][x]) * $signed({1'b0, mf_r[class8(y, x)]});
        end
      end
    end
  end

  // A negative product takes 2^q - 1 - f before the arithmetic shift, which rounds its magnitude
  // exactly like that of a positive one and so avoids a negation after the shift.
  always_ff @(posedge i_clk) begin
    if (i_adv && valid_r[0]) begin
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          logic signed [PROD_W-1:0] biased;
          biased = prod_r[y][x] +
              $signed({{(PROD_W - OFFSET_W) {1'b0}}, prod_r[y][x][PROD_W-1] ? down_q_r : up_q_r});
          o_level[y][x] <= zero_r ? '0 : COEF_W'(biased >>> shift_q_r);
        end
      end
    end
  end

  assign o_valid = valid_r[1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({valid_r, i_adv}))
  else $error("quantizer valid unknown");
`endif

endmodule
