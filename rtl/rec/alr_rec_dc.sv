module alr_rec_dc
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_rec_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_valid,
    input  logic                            i_zero,
    input  qp_split_t                       i_split,
    input  coef_t     [3:0][3:0]            i_dc,
    output logic                            o_valid,
    output coef_t     [3:0][3:0]            o_level,
    output logic      [3:0][3:0][DEQ_W-1:0] o_dcy
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned SUM_W = 18;
  localparam int unsigned PROD_W = 31;
  localparam int unsigned OFFSET_W = 25;
  localparam int unsigned SHIFT_W = 5;

  typedef int mat_t[4][4];

  logic        [  STAGES-1:0] valid_r;
  logic                       zero_r;
  logic        [        14:0] mf_r;
  logic        [ SHIFT_W-1:0] shift_r;
  logic        [OFFSET_W-1:0] up_r;
  logic        [OFFSET_W-1:0] down_r;
  logic        [         9:0] scale_r;
  logic        [         5:0] round_r;
  logic        [         1:0] left_r;
  logic        [         2:0] right_r;
  logic signed [   SUM_W-1:0] half_r   [4][4];
  logic signed [  PROD_W-1:0] prod_r   [4][4];
  logic signed [   SUM_W-1:0] inv_r    [4][4];
  mat_t                       full;
  mat_t                       inv_full;
  logic        [ SHIFT_W-1:0] shift;
  logic        [OFFSET_W-1:0] offset;

  // c * H4 on rows, then H4 * t on columns
  function automatic mat_t hadamard_rows(input mat_t c);
    mat_t t;
    for (int row = 0; row < 4; row++) begin
      t[row][0] = c[row][0] + c[row][1] + c[row][2] + c[row][3];
      t[row][1] = c[row][0] + c[row][1] - c[row][2] - c[row][3];
      t[row][2] = c[row][0] - c[row][1] - c[row][2] + c[row][3];
      t[row][3] = c[row][0] - c[row][1] + c[row][2] - c[row][3];
    end
    return t;
  endfunction

  function automatic mat_t hadamard_cols(input mat_t c);
    mat_t t;
    for (int col = 0; col < 4; col++) begin
      t[0][col] = c[0][col] + c[1][col] + c[2][col] + c[3][col];
      t[1][col] = c[0][col] + c[1][col] - c[2][col] - c[3][col];
      t[2][col] = c[0][col] - c[1][col] - c[2][col] + c[3][col];
      t[3][col] = c[0][col] - c[1][col] + c[2][col] - c[3][col];
    end
    return t;
  endfunction

  always_comb begin
    mat_t dc;
    mat_t levels;
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        dc[row][col]     = int'(i_dc[row][col]);
        levels[row][col] = int'(o_level[row][col]);
      end
    end
    full     = hadamard_cols(hadamard_rows(dc));
    inv_full = hadamard_cols(hadamard_rows(levels));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // constants of the macroblock
  assign shift  = SHIFT_W'(16 + 32'(i_split.per));
  assign offset = OFFSET_W'({THIRD_TABLE[i_split.per], 1'b0});

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      zero_r  <= i_zero;
      mf_r    <= MF4_TABLE[i_split.rem][0];
      shift_r <= shift;
      up_r    <= offset;
      down_r  <= OFFSET_W'((32'd1 << shift) - 32'd1) - offset;
      scale_r <= {V4_TABLE[i_split.rem][0], 4'b0};
      round_r <= (i_split.per >= 4'd6) ? 6'd0 : 6'd1 << (4'd5 - i_split.per);
      left_r  <= (i_split.per >= 4'd6) ? 2'(i_split.per - 4'd6) : 2'd0;
      right_r <= (i_split.per >= 4'd6) ? 3'd0 : 3'(4'd6 - i_split.per);
    end
  end

  always_ff @(posedge i_clk) begin
    // forward transform and halving
    if (i_valid) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          half_r[row][col] <= SUM_W'(full[row][col] >>> 1);
        end
      end
    end

    // quantize, with the offset of a negative product chosen as in alr_rec_quant
    if (valid_r[0]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          prod_r[row][col] <= PROD_W'(half_r[row][col]) * $signed({1'b0, mf_r});
        end
      end
    end
    if (valid_r[1]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          logic signed [PROD_W-1:0] biased;
          biased = prod_r[row][col] +
              $signed({{(PROD_W - OFFSET_W) {1'b0}}, prod_r[row][col][PROD_W-1] ? down_r : up_r});
          o_level[row][col] <= zero_r ? '0 : COEF_W'(biased >>> shift_r);
        end
      end
    end

    // inverse transform and scale
    if (valid_r[2]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          inv_r[row][col] <= SUM_W'(inv_full[row][col]);
        end
      end
    end
    if (valid_r[3]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          logic signed [31:0] scaled;
          scaled = 32'(inv_r[row][col]) * $signed({1'b0, scale_r}) + $signed({26'd0, round_r});
          o_dcy[row][col] <= DEQ_W'((scaled <<< left_r) >>> right_r);
        end
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r))
  else $error("dc path valid unknown");

  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (valid_r == '0))
  else $error("dc path restarted while busy");
`endif

endmodule
