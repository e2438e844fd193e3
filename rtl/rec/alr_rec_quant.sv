module alr_rec_quant
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_rec_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_adv,
    input  logic                            i_valid,
    input  logic                            i_small,
    input  logic                            i_zero,
    input  qp_split_t                       i_split,
    input  logic      [7:0][7:0][MAG_W-1:0] i_mag,
    input  logic      [7:0][7:0]            i_neg,
    output logic                            o_valid,
    output logic      [7:0][7:0][MAG_W-1:0] o_mag,
    output logic      [7:0][7:0]            o_neg
);

  localparam int unsigned PROD_W = 30;
  localparam int unsigned SHIFT_W = 5;

  logic [        1:0]       valid_r;
  logic [ PROD_W-1:0]       prod_r   [8][8];
  logic [        7:0][ 7:0] neg_r;
  logic [SHIFT_W-1:0]       shift_r;
  logic                     zero_r;
  logic [       22:0]       offset_r;
  logic [SHIFT_W-1:0]       shift;
  logic [        5:0][14:0] mf8;
  logic [        2:0][14:0] mf4;

  // multipliers of this qp
  assign shift = i_small ? SHIFT_W'(15 + 32'(i_split.per)) : SHIFT_W'(16 + 32'(i_split.per));

  always_comb begin
    for (int cls = 0; cls < 6; cls++) begin
      mf8[cls] = MF8_TABLE[i_split.rem][cls];
    end
    for (int cls = 0; cls < 3; cls++) begin
      mf4[cls] = MF4_TABLE[i_split.rem][cls];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (i_adv) begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  // scale
  always_ff @(posedge i_clk) begin
    if (i_adv && i_valid) begin
      shift_r  <= shift;
      zero_r   <= i_zero;
      offset_r <= THIRD_TABLE[32'(shift)-Q_MIN];
      neg_r    <= i_neg;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          prod_r[y][x] <= PROD_W'(i_mag[y][x]) *
              PROD_W'(i_small ? mf4[class4(y%4, x%4)] : mf8[class8(y, x)]);
        end
      end
    end
  end

  // round and shift
  always_ff @(posedge i_clk) begin
    if (i_adv && valid_r[0]) begin
      o_neg <= neg_r;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          o_mag[y][x] <= zero_r ? '0 : MAG_W'((prod_r[y][x] + PROD_W'(offset_r)) >> shift_r);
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
