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

  localparam int unsigned STAGES = 10;
  localparam int unsigned SUM_W = 18;
  localparam int unsigned PROD_W = 29;
  localparam int unsigned DEQ_PROD_W = 28;

  typedef int mat_t[4][4];

  logic        [    STAGES-1:0]      valid_r;
  logic                              zero_r;
  logic signed [     SUM_W-1:0]      rows_r    [4] [4];
  logic signed [     SUM_W-1:0]      full_r    [4] [4];
  logic        [       MAG_W:0]      abs_r     [4] [4];
  logic        [           3:0][3:0] neg_r     [3];
  logic        [    PROD_W-1:0]      prod_r    [4] [4];
  logic        [     MAG_W-1:0]      mag_r     [4] [4];
  logic signed [     SUM_W-1:0]      inv_rows_r[4] [4];
  logic signed [     SUM_W-1:0]      inv_full_r[4] [4];
  logic signed [DEQ_PROD_W-1:0]      scaled_r  [4] [4];
  qp_split_t                         split_r;
  mat_t                              rows;
  mat_t                              full;
  mat_t                              inv_rows;
  mat_t                              inv_full;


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
    mat_t held;
    mat_t levels;
    mat_t inv_held;
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        dc[row][col]       = int'(i_dc[row][col]);
        held[row][col]     = int'(rows_r[row][col]);
        levels[row][col]   = int'(o_level[row][col]);
        inv_held[row][col] = int'(inv_rows_r[row][col]);
      end
    end
    rows     = hadamard_rows(dc);
    full     = hadamard_cols(held);
    inv_rows = hadamard_rows(levels);
    inv_full = hadamard_cols(inv_held);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    // forward transform
    if (i_valid) begin
      split_r <= i_split;
      zero_r  <= i_zero;
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          rows_r[row][col] <= SUM_W'(rows[row][col]);
        end
      end
    end
    if (valid_r[0]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          full_r[row][col] <= SUM_W'(full[row][col]);
        end
      end
    end
    if (valid_r[1]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          logic signed [SUM_W-1:0] half;
          half = full_r[row][col] >>> 1;
          neg_r[0][row][col] <= half[SUM_W-1];
          abs_r[row][col]    <= (MAG_W + 1)'(half[SUM_W-1] ? -half : half);
        end
      end
    end

    // quantize
    if (valid_r[2]) begin
      neg_r[1] <= neg_r[0];
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          prod_r[row][col] <= PROD_W'(abs_r[row][col]) * PROD_W'(MF4_TABLE[split_r.rem][0]);
        end
      end
    end
    if (valid_r[3]) begin
      neg_r[2] <= neg_r[1];
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          logic [PROD_W-1:0] rounded;
          rounded = prod_r[row][col] + PROD_W'({THIRD_TABLE[split_r.per], 1'b0});
          mag_r[row][col] <= zero_r ? '0 : MAG_W'(rounded >> (16 + 32'(split_r.per)));
        end
      end
    end
    if (valid_r[4]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          o_level[row][col] <= neg_r[2][row][col] ? -COEF_W'(mag_r[row][col])
                                                  : COEF_W'(mag_r[row][col]);
        end
      end
    end

    // inverse transform and scale
    if (valid_r[5]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          inv_rows_r[row][col] <= SUM_W'(inv_rows[row][col]);
        end
      end
    end
    if (valid_r[6]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          inv_full_r[row][col] <= SUM_W'(inv_full[row][col]);
        end
      end
    end
    if (valid_r[7]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          scaled_r[row][col] <= DEQ_PROD_W'(inv_full_r[row][col]) *
              $signed({1'b0, V4_TABLE[split_r.rem][0], 4'b0});
        end
      end
    end
    if (valid_r[8]) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          if (split_r.per >= 4'd6) begin
            o_dcy[row][col] <= DEQ_W'(scaled_r[row][col] <<< (split_r.per - 4'd6));
          end else begin
            o_dcy[row][col] <= DEQ_W'((scaled_r[row][col]
                + (DEQ_PROD_W'(1) <<< (4'd5 - split_r.per))) >>> (4'd6 - split_r.per));
          end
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
