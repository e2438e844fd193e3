module alr_cd_mbprep
  import alr_pkg::*;
  import alr_cd_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic    [HALVES-1:0] i_half_loaded,
    input  logic    [HALVES-1:0] i_half_release,
    input  line_t   [HALVES-1:0] i_left,
    input  line_t   [HALVES-1:0] i_top,
    input  pix_t    [HALVES-1:0] i_corner,
    input  mb_pos_t [HALVES-1:0] i_pos,
    output logic    [HALVES-1:0] o_half_ready,
    output mb_ref_t [HALVES-1:0] o_mb_ref,
    output logic                 o_idle,
    output logic                 o_busy
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned DIFF_W = PIX_W + 1;
  localparam int unsigned WDIFF_W = DIFF_W + 4;
  localparam int unsigned GRAD_SUM_W = 16;
  localparam int unsigned TERMS = 8;
  localparam int unsigned PAIRS = TERMS / 2;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [WDIFF_W+1:0] pair_t;
  typedef logic signed [GRAD_SUM_W-1:0] gsum_t;

  logic                                        ptr_r;
  logic        [    STAGES-1:0]                valid_r;
  logic        [    STAGES-1:0]                half_r;
  logic        [    HALVES-1:0]                ready_r;
  logic                                        start;

  // stage 1: differences and byte sums
  diff_t       [     TERMS-1:0]                diff_h_r;
  diff_t       [     TERMS-1:0]                diff_v_r;
  logic        [           1:0][ROW_SUM_W-1:0] sum_top_r;
  logic        [           1:0][ROW_SUM_W-1:0] sum_left_r;
  logic        [       PIX_W:0]                far_corner_r;
  logic                                        avail_a_r;
  logic                                        avail_b_r;

  // stage 2: weighted pairs
  pair_t       [     PAIRS-1:0]                pair_h_r;
  pair_t       [     PAIRS-1:0]                pair_v_r;
  logic        [LINE_SUM_W-1:0]                total_top_r;
  logic        [LINE_SUM_W-1:0]                total_left_r;
  logic        [       PIX_W:0]                far_corner2_r;
  logic                                        avail_a2_r;
  logic                                        avail_b2_r;

  // stage 3: gradients and dc
  gsum_t                                       grad_h_r;
  gsum_t                                       grad_v_r;
  pix_t                                        dc3_r;
  logic        [       PIX_W:0]                far_corner3_r;

  // stage 4: b and c
  grad_t                                       b4_r;
  grad_t                                       c4_r;
  pix_t                                        dc4_r;
  logic        [       PIX_W:0]                far_corner4_r;

  // stage 5: steps and b + c
  grad_t                                       b5_r;
  grad_t                                       c5_r;
  plane_t                                      bc5_r;
  plane_t      [  BLK_SIZE-1:0]                step5_r;
  pix_t                                        dc5_r;
  plane_t                                      a5_r;

  // stage 6: plane origin
  plane_t                                      origin_r;
  grad_t                                       b6_r;
  grad_t                                       c6_r;
  plane_t                                      bc6_r;
  plane_t      [  BLK_SIZE-1:0]                step6_r;
  pix_t                                        dc6_r;

  // results
  mb_ref_t                                     ref_r         [HALVES];

  diff_t       [     TERMS-1:0]                diff_h;
  diff_t       [     TERMS-1:0]                diff_v;
  logic        [           1:0][ROW_SUM_W-1:0] sum_top;
  logic        [           1:0][ROW_SUM_W-1:0] sum_left;
  line_t                                       top;
  line_t                                       left;
  pix_t                                        corner;
  logic        [LINE_SUM_W+1:0]                dc_both;
  logic        [  LINE_SUM_W:0]                dc_top;
  logic        [  LINE_SUM_W:0]                dc_left;
  gsum_t                                       grad_h_sum;
  gsum_t                                       grad_v_sum;
  logic signed [GRAD_SUM_W+3:0]                grad_h5;
  logic signed [GRAD_SUM_W+3:0]                grad_v5;

  assign start  = i_half_loaded[ptr_r] && !ready_r[ptr_r] && !i_flush;
  assign top    = i_top[ptr_r];
  assign left   = i_left[ptr_r];
  assign corner = i_corner[ptr_r];

  // plane differences, p[-1, -1] closes both sums
  always_comb begin
    for (int i = 0; i < TERMS; i++) begin
      if (i == TERMS - 1) begin
        diff_h[i] = diff_t'({1'b0, top[8+i]}) - diff_t'({1'b0, corner});
        diff_v[i] = diff_t'({1'b0, left[8+i]}) - diff_t'({1'b0, corner});
      end else begin
        diff_h[i] = diff_t'({1'b0, top[8+i]}) - diff_t'({1'b0, top[6-i]});
        diff_v[i] = diff_t'({1'b0, left[8+i]}) - diff_t'({1'b0, left[6-i]});
      end
    end
    for (int half = 0; half < 2; half++) begin
      sum_top[half]  = '0;
      sum_left[half] = '0;
      for (int i = 0; i < 8; i++) begin
        sum_top[half]  = sum_top[half] + ROW_SUM_W'(top[half*8+i]);
        sum_left[half] = sum_left[half] + ROW_SUM_W'(left[half*8+i]);
      end
    end
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ptr_r   <= 1'b0;
      valid_r <= '0;
      ready_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], start};
      if (start) begin
        ptr_r <= !ptr_r;
      end
      ready_r <= ready_r & ~i_half_release;
      if (valid_r[STAGES-1]) begin
        ready_r[half_r[STAGES-1]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      half_r[0] <= ptr_r;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        half_r[stage] <= half_r[stage-1];
      end
    end
  end

  // stage 1
  always_ff @(posedge i_clk) begin
    if (start) begin
      diff_h_r     <= diff_h;
      diff_v_r     <= diff_v;
      sum_top_r    <= sum_top;
      sum_left_r   <= sum_left;
      far_corner_r <= {1'b0, top[LINE_BYTES-1]} + {1'b0, left[LINE_BYTES-1]} + 1'b1;
      avail_a_r    <= i_pos[ptr_r].avail_a;
      avail_b_r    <= i_pos[ptr_r].avail_b;
    end
  end

  // stage 2
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int j = 0; j < PAIRS; j++) begin
        pair_h_r[j] <= pair_t'(diff_h_r[2*j]) * pair_t'(2 * j + 1)
            + pair_t'(diff_h_r[2*j+1]) * pair_t'(2 * j + 2);
        pair_v_r[j] <= pair_t'(diff_v_r[2*j]) * pair_t'(2 * j + 1)
            + pair_t'(diff_v_r[2*j+1]) * pair_t'(2 * j + 2);
      end
      total_top_r   <= LINE_SUM_W'(sum_top_r[0]) + LINE_SUM_W'(sum_top_r[1]);
      total_left_r  <= LINE_SUM_W'(sum_left_r[0]) + LINE_SUM_W'(sum_left_r[1]);
      far_corner2_r <= far_corner_r;
      avail_a2_r    <= avail_a_r;
      avail_b2_r    <= avail_b_r;
    end
  end

  // stage 3
  assign grad_h_sum = (gsum_t'(pair_h_r[0]) + gsum_t'(pair_h_r[1]))
      + (gsum_t'(pair_h_r[2]) + gsum_t'(pair_h_r[3]));
  assign grad_v_sum = (gsum_t'(pair_v_r[0]) + gsum_t'(pair_v_r[1]))
      + (gsum_t'(pair_v_r[2]) + gsum_t'(pair_v_r[3]));
  assign dc_both = (LINE_SUM_W + 2)'(total_top_r) + (LINE_SUM_W + 2)'(total_left_r) + 16;
  assign dc_top = (LINE_SUM_W + 1)'(total_top_r) + 8;
  assign dc_left = (LINE_SUM_W + 1)'(total_left_r) + 8;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      grad_h_r      <= grad_h_sum;
      grad_v_r      <= grad_v_sum;
      far_corner3_r <= far_corner2_r;
      if (avail_a2_r && avail_b2_r) begin
        dc3_r <= pix_t'(dc_both >> 5);
      end else if (avail_b2_r) begin
        dc3_r <= pix_t'(dc_top >> 4);
      end else if (avail_a2_r) begin
        dc3_r <= pix_t'(dc_left >> 4);
      end else begin
        dc3_r <= 8'd128;
      end
    end
  end

  // stage 4: b = (5 * H + 32) >> 6, c = (5 * V + 32) >> 6
  assign grad_h5 = (GRAD_SUM_W + 4)'(grad_h_r) * 5 + 32;
  assign grad_v5 = (GRAD_SUM_W + 4)'(grad_v_r) * 5 + 32;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      b4_r          <= grad_t'(grad_h5 >>> 6);
      c4_r          <= grad_t'(grad_v5 >>> 6);
      dc4_r         <= dc3_r;
      far_corner4_r <= far_corner3_r;
    end
  end

  // stage 5
  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      b5_r  <= b4_r;
      c5_r  <= c4_r;
      bc5_r <= plane_t'(b4_r) + plane_t'(c4_r);
      for (int i = 0; i < BLK_SIZE; i++) begin
        step5_r[i] <= plane_t'(b4_r) * plane_t'(i);
      end
      dc5_r <= dc4_r;
      a5_r  <= plane_t'({far_corner4_r, 4'b0000});
    end
  end

  // stage 6: a + 16 - 7 * (b + c)
  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      origin_r <= a5_r - ((bc5_r <<< 3) - bc5_r);
      b6_r     <= b5_r;
      c6_r     <= c5_r;
      bc6_r    <= bc5_r;
      step6_r  <= step5_r;
      dc6_r    <= dc5_r;
    end
  end

  // stage 7: origin of every 8x8 block
  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      ref_r[half_r[5]].dc      <= dc6_r;
      ref_r[half_r[5]].grad_y  <= c6_r;
      ref_r[half_r[5]].step    <= step6_r;
      ref_r[half_r[5]].base[0] <= origin_r;
      ref_r[half_r[5]].base[1] <= origin_r + (plane_t'(b6_r) <<< 3);
      ref_r[half_r[5]].base[2] <= origin_r + (plane_t'(c6_r) <<< 3);
      ref_r[half_r[5]].base[3] <= origin_r + (bc6_r <<< 3);
    end
  end

  assign o_half_ready = ready_r;
  assign o_idle       = (valid_r == '0) && (ready_r == '0);
  assign o_busy       = start || (valid_r != '0);

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      o_mb_ref[h] = ref_r[h];
    end
  end

`ifndef SYNTHESIS
  a_ready_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (ready_r & ~i_half_loaded) == '0)
  else $error("16x16 references ready for a half that is not loaded");
`endif

endmodule
