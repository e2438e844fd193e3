module alr_rec_dequant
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
    input  qp_split_t                       i_split,
    input  logic      [7:0][7:0][MAG_W-1:0] i_mag,
    input  logic      [7:0][7:0]            i_neg,
    output logic                            o_valid,
    output blk_coef_t                       o_level,
    output logic      [7:0][7:0][DEQ_W-1:0] o_deq
);

  localparam int unsigned PROD_W = 21;
  localparam int unsigned SCALED_W = 28;

  logic      [       1:0]      valid_r;
  logic      [PROD_W-1:0]      prod_r     [8][8];
  logic      [       7:0][7:0] neg_r;
  blk_coef_t                   level_r;
  logic                        small_r;
  logic      [       3:0]      per_r;
  logic      [       5:0][5:0] v8;
  logic      [       2:0][5:0] v4;
  logic                        left_shift;
  logic      [       3:0]      amount;


  always_comb begin
    for (int cls = 0; cls < 6; cls++) begin
      v8[cls] = V8_TABLE[i_split.rem][cls];
    end
    for (int cls = 0; cls < 3; cls++) begin
      v4[cls] = V4_TABLE[i_split.rem][cls];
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
      small_r <= i_small;
      per_r   <= i_split.per;
      neg_r   <= i_neg;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          level_r[y][x] <= i_neg[y][x] ? -COEF_W'(i_mag[y][x]) : COEF_W'(i_mag[y][x]);
          prod_r[y][x] <= PROD_W'(i_mag[y][x]) * PROD_W'(i_small ? v4[class4(
              y%4, x%4
          )] : v8[class8(
              y, x
          )]);
        end
      end
    end
  end

  // flat weights of 16 are folded into the shift amount
  assign left_shift = small_r ? 1'b1 : (per_r >= 4'd2);
  assign amount     = small_r ? per_r : (left_shift ? per_r - 4'd2 : 4'd2 - per_r);

  always_ff @(posedge i_clk) begin
    if (i_adv && valid_r[0]) begin
      o_level <= level_r;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          logic signed [SCALED_W-1:0] scaled;
          scaled = neg_r[y][x] ? -SCALED_W'(prod_r[y][x]) : SCALED_W'(prod_r[y][x]);
          if (left_shift) begin
            o_deq[y][x] <= DEQ_W'(scaled <<< amount);
          end else begin
            o_deq[y][x] <= DEQ_W'((scaled + (SCALED_W'(1) <<< (amount - 4'd1))) >>> amount);
          end
        end
      end
    end
  end

  assign o_valid = valid_r[1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({valid_r, i_adv}))
  else $error("dequantizer valid unknown");
`endif

endmodule
