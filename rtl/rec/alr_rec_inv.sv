module alr_rec_inv
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_rec_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_adv,
    input  logic                           i_valid,
    input  logic                           i_small,
    input  logic                           i_dc_sel,
    input  logic     [1:0][1:0][DEQ_W-1:0] i_dc,
    input  logic     [7:0][7:0][DEQ_W-1:0] i_deq,
    input  blk_pix_t                       i_pred,
    output logic                           o_valid,
    output blk_pix_t                       o_recon
);

  localparam int unsigned STAGES = 2;

  typedef int vec_t[8];

  logic        [STAGES-1:0] valid_r;
  logic                     small_r;
  blk_pix_t                 pred_r   [STAGES];
  logic signed [ INV_W-1:0] row_out_r[     8] [8];
  logic signed [ INV_W-1:0] col_out_r[     8] [8];

  vec_t                     row_out  [     8];
  vec_t                     col_out  [     8];

  // first level, with the four-operand odd sums
  function automatic vec_t a8(input vec_t d);
    vec_t o;
    o[0] = d[0] + d[4];
    o[4] = d[0] - d[4];
    o[2] = (d[2] >>> 1) - d[6];
    o[6] = d[2] + (d[6] >>> 1);
    o[1] = d[5] - d[3] - (d[7] + (d[7] >>> 1));
    o[3] = d[1] + d[7] - (d[3] + (d[3] >>> 1));
    o[5] = d[7] - d[1] + (d[5] + (d[5] >>> 1));
    o[7] = d[3] + d[5] + (d[1] + (d[1] >>> 1));
    return o;
  endfunction

  function automatic vec_t out8(input vec_t a);
    vec_t b;
    vec_t o;
    b[0] = a[0] + a[6];
    b[2] = a[4] + a[2];
    b[4] = a[4] - a[2];
    b[6] = a[0] - a[6];
    b[1] = a[1] + (a[7] >>> 2);
    b[7] = a[7] - (a[1] >>> 2);
    b[3] = a[3] + (a[5] >>> 2);
    b[5] = (a[3] >>> 2) - a[5];
    o[0] = b[0] + b[7];
    o[1] = b[2] + b[5];
    o[2] = b[4] + b[3];
    o[3] = b[6] + b[1];
    o[4] = b[6] - b[1];
    o[5] = b[4] - b[3];
    o[6] = b[2] - b[5];
    o[7] = b[0] - b[7];
    return o;
  endfunction

  function automatic vec_t a4x2(input vec_t d);
    vec_t o;
    for (int half = 0; half < 8; half += 4) begin
      o[half]   = d[half] + d[half+2];
      o[half+1] = d[half] - d[half+2];
      o[half+2] = (d[half+1] >>> 1) - d[half+3];
      o[half+3] = d[half+1] + (d[half+3] >>> 1);
    end
    return o;
  endfunction

  function automatic vec_t out4x2(input vec_t e);
    vec_t o;
    for (int half = 0; half < 8; half += 4) begin
      o[half]   = e[half] + e[half+3];
      o[half+1] = e[half+1] + e[half+2];
      o[half+2] = e[half+1] - e[half+2];
      o[half+3] = e[half] - e[half+3];
    end
    return o;
  endfunction

  function automatic vec_t inv_line(input vec_t d, input logic four);
    return four ? out4x2(a4x2(d)) : out8(a8(d));
  endfunction

  // rows, then columns, one pass per stage
  always_comb begin
    for (int y = 0; y < 8; y++) begin
      vec_t coef;
      for (int x = 0; x < 8; x++) begin
        coef[x] = int'($signed(i_deq[y][x]));
        if (i_dc_sel && (y % 4 == 0) && (x % 4 == 0)) begin
          coef[x] = int'($signed(i_dc[y/4][x/4]));
        end
      end
      row_out[y] = inv_line(coef, i_small);
    end
    for (int x = 0; x < 8; x++) begin
      vec_t column;
      for (int y = 0; y < 8; y++) begin
        column[y] = int'(row_out_r[y][x]);
      end
      col_out[x] = inv_line(column, small_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else if (i_adv) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv && i_valid) begin
      small_r   <= i_small;
      pred_r[0] <= i_pred;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          row_out_r[y][x] <= INV_W'(row_out[y][x]);
        end
      end
    end
    if (i_adv && valid_r[0]) begin
      pred_r[1] <= pred_r[0];
      for (int x = 0; x < 8; x++) begin
        for (int y = 0; y < 8; y++) begin
          col_out_r[x][y] <= INV_W'(col_out[x][y]);
        end
      end
    end
  end

  // add prediction and clip, read by the output stage
  always_comb begin
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        int sample;
        sample        = int'(pred_r[1][y][x]) + ((int'(col_out_r[x][y]) + 32) >>> 6);
        o_recon[y][x] = (sample < 0) ? 8'd0 : ((sample > 255) ? 8'd255 : PIX_W'(sample));
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({valid_r, i_adv}))
  else $error("inverse transform valid unknown");
`endif

endmodule
