module alr_fd_satd
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_fd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_valid,
    input  blk_pix_t                     i_src,
    input  blk_pix_t                     i_pred,
    input  logic     [LAMBDA_BITS_W-1:0] i_lambda_bits,
    output logic                         o_valid,
    output logic     [       COST_W-1:0] o_cost
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned ROW1_W = 11;
  localparam int unsigned ROW_W = 13;
  localparam int unsigned COL2_W = 15;
  localparam int unsigned ABS_W = 15;
  localparam int unsigned SUM1_W = 18;
  localparam int unsigned SUM2_W = 21;

  typedef int vec_t[8];

  logic        [       STAGES-1:0] valid_r;
  logic        [LAMBDA_BITS_W-1:0] lambda_r[STAGES-1];
  logic signed [       ROW1_W-1:0] row1_r  [       8] [8];
  logic signed [        ROW_W-1:0] row_r   [       8] [8];
  logic signed [       COL2_W-1:0] col2_r  [       8] [8];
  logic        [        ABS_W-1:0] abs_r   [      64];
  logic        [       SUM1_W-1:0] sum1_r  [       8];

  // butterfly level with the given pair distance
  function automatic vec_t level(input vec_t v, input int distance);
    vec_t o;
    for (int i = 0; i < 8; i++) begin
      if ((i / distance) % 2 == 0) begin
        o[i] = v[i] + v[i+distance];
      end else begin
        o[i] = v[i-distance] - v[i];
      end
    end
    return o;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    // residual and first row level
    if (i_valid) begin
      lambda_r[0] <= i_lambda_bits;
      for (int y = 0; y < 8; y++) begin
        vec_t residual;
        vec_t out;
        for (int x = 0; x < 8; x++) begin
          residual[x] = int'(i_src[y][x]) - int'(i_pred[y][x]);
        end
        out = level(residual, 1);
        for (int x = 0; x < 8; x++) begin
          row1_r[y][x] <= ROW1_W'(out[x]);
        end
      end
    end

    // rest of the rows
    if (valid_r[0]) begin
      lambda_r[1] <= lambda_r[0];
      for (int y = 0; y < 8; y++) begin
        vec_t held;
        vec_t out;
        for (int x = 0; x < 8; x++) begin
          held[x] = int'(row1_r[y][x]);
        end
        out = level(level(held, 2), 4);
        for (int x = 0; x < 8; x++) begin
          row_r[y][x] <= ROW_W'(out[x]);
        end
      end
    end

    // columns
    if (valid_r[1]) begin
      lambda_r[2] <= lambda_r[1];
      for (int x = 0; x < 8; x++) begin
        vec_t held;
        vec_t out;
        for (int y = 0; y < 8; y++) begin
          held[y] = int'(row_r[y][x]);
        end
        out = level(level(held, 1), 2);
        for (int y = 0; y < 8; y++) begin
          col2_r[y][x] <= COL2_W'(out[y]);
        end
      end
    end
    if (valid_r[2]) begin
      lambda_r[3] <= lambda_r[2];
      for (int x = 0; x < 8; x++) begin
        vec_t held;
        vec_t out;
        for (int y = 0; y < 8; y++) begin
          held[y] = int'(col2_r[y][x]);
        end
        out = level(held, 4);
        for (int y = 0; y < 8; y++) begin
          abs_r[8*y+x] <= ABS_W'((out[y] < 0) ? -out[y] : out[y]);
        end
      end
    end

    // sum of magnitudes, eight per group
    if (valid_r[3]) begin
      lambda_r[4] <= lambda_r[3];
      for (int group = 0; group < 8; group++) begin
        logic [SUM1_W-1:0] sum;
        sum = '0;
        for (int k = 0; k < 8; k++) begin
          sum = sum + SUM1_W'(abs_r[8*group+k]);
        end
        sum1_r[group] <= sum;
      end
    end

    // lambda_bits enters the sum as 4 * lambda_bits, so the rounding shift also yields the cost
    if (valid_r[4]) begin
      logic [SUM2_W-1:0] sum;
      sum = SUM2_W'({lambda_r[4], 2'b10});
      for (int group = 0; group < 8; group++) begin
        sum = sum + SUM2_W'(sum1_r[group]);
      end
      o_cost <= COST_W'(sum >> 2);
    end
  end

  assign o_valid = valid_r[STAGES-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r))
  else $error("cost pipeline valid unknown");
`endif

endmodule
