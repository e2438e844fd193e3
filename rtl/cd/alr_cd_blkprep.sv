module alr_cd_blkprep
  import alr_pkg::*;
  import alr_cd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic     [HALVES-1:0] i_half_loaded,
    input  mb_src_t  [HALVES-1:0] i_src,
    input  line_t    [HALVES-1:0] i_left,
    input  line_t    [HALVES-1:0] i_top,
    input  line_t    [HALVES-1:0] i_next,
    input  pix_t     [HALVES-1:0] i_corner,
    input  mb_pos_t  [HALVES-1:0] i_pos,
    input  logic     [  SETS-1:0] i_set_release,
    output logic     [  SETS-1:0] o_set_full,
    output blk_ref_t [  SETS-1:0] o_set,
    output logic                  o_idle,
    output logic                  o_busy
);

  localparam int unsigned SIDE = BLK_SIZE;
  localparam int unsigned TOP_LEN = 2 * BLK_SIZE;
  localparam int unsigned TAP_W = PIX_W + 2;

  typedef logic [TAP_W-1:0] tap_t;

  logic                     half_r;
  logic     [          1:0] blk_r;
  logic     [     SETS-1:0] busy_r;
  logic     [     SETS-1:0] full_r;
  logic                     start;

  // stage 1: filtered edge
  logic                     valid1_r;
  logic                     set1_r;
  pix_t     [ EDGE_LEN-1:0] edge1_r;
  logic                     avail_top1_r;
  logic                     avail_left1_r;
  logic                     avail_corner1_r;

  // stage 2: taps written, sums for dc
  logic                     valid2_r;
  logic                     set2_r;
  logic                     avail_top2_r;
  logic                     avail_left2_r;
  logic     [ROW_SUM_W-1:0] sum_top2_r;
  logic     [ROW_SUM_W-1:0] sum_left2_r;

  blk_ref_t                 set_r           [SETS];

  // raw references of the block
  line_t                    src7;
  pix_t     [  TOP_LEN-1:0] top;
  pix_t     [     SIDE-1:0] left;
  pix_t                     corner;
  logic                     avail_top;
  logic                     avail_right;
  logic                     avail_left;
  logic                     avail_corner;
  pix_t     [  TOP_LEN-1:0] filtered_top;
  pix_t     [     SIDE-1:0] filtered_left;
  pix_t                     filtered_corner;
  pix_t     [ EDGE_LEN-1:0] edge_value;
  pix_t     [ EDGE_LEN-2:0] two_tap;
  pix_t     [ EDGE_LEN-1:0] three_tap;
  logic     [ROW_SUM_W-1:0] sum_top;
  logic     [ROW_SUM_W-1:0] sum_left;
  logic     [ROW_SUM_W+1:0] dc_both;
  logic     [  ROW_SUM_W:0] dc_top;
  logic     [  ROW_SUM_W:0] dc_left;

  function automatic pix_t tap3(input pix_t a, input pix_t b, input pix_t c);
    tap_t sum;
    sum = tap_t'(a) + (tap_t'(b) << 1) + tap_t'(c) + tap_t'(2);
    return pix_t'(sum >> 2);
  endfunction

  function automatic pix_t tap2(input pix_t a, input pix_t b);
    logic [PIX_W:0] sum;
    sum = {1'b0, a} + {1'b0, b} + 1'b1;
    return pix_t'(sum >> 1);
  endfunction

  assign start = i_half_loaded[half_r] && !busy_r[blk_r[0]] && !i_flush;
  assign src7  = i_src[half_r][7];

  // gather
  always_comb begin
    top          = '0;
    left         = '0;
    corner       = '0;
    avail_top    = 1'b0;
    avail_right  = 1'b0;
    avail_left   = 1'b0;
    avail_corner = 1'b0;
    case (blk_r)
      2'd0: begin
        top    = i_top[half_r];
        corner = i_corner[half_r];
        for (int y = 0; y < SIDE; y++) begin
          left[y] = i_left[half_r][y];
        end
        avail_top    = i_pos[half_r].avail_b;
        avail_right  = i_pos[half_r].avail_b;
        avail_left   = i_pos[half_r].avail_a;
        avail_corner = i_pos[half_r].avail_d;
      end
      2'd1: begin
        for (int x = 0; x < SIDE; x++) begin
          top[x]      = i_top[half_r][SIDE+x];
          top[SIDE+x] = i_next[half_r][x];
        end
        corner = i_top[half_r][SIDE-1];
        for (int y = 0; y < SIDE; y++) begin
          left[y] = i_src[half_r][y][SIDE-1];
        end
        avail_top    = i_pos[half_r].avail_b;
        avail_right  = i_pos[half_r].avail_c;
        avail_left   = 1'b1;
        avail_corner = i_pos[half_r].avail_b;
      end
      2'd2: begin
        top    = src7;
        corner = i_left[half_r][SIDE-1];
        for (int y = 0; y < SIDE; y++) begin
          left[y] = i_left[half_r][SIDE+y];
        end
        avail_top    = 1'b1;
        avail_right  = 1'b1;
        avail_left   = i_pos[half_r].avail_a;
        avail_corner = i_pos[half_r].avail_a;
      end
      default: begin
        for (int x = 0; x < SIDE; x++) begin
          top[x] = src7[SIDE+x];
        end
        corner = src7[SIDE-1];
        for (int y = 0; y < SIDE; y++) begin
          left[y] = i_src[half_r][SIDE+y][SIDE-1];
        end
        avail_top    = 1'b1;
        avail_right  = 1'b0;
        avail_left   = 1'b1;
        avail_corner = 1'b1;
      end
    endcase
    if (!avail_right) begin
      for (int x = SIDE; x < TOP_LEN; x++) begin
        top[x] = top[SIDE-1];
      end
    end
  end

  // reference filter
  always_comb begin
    if (avail_corner) begin
      filtered_top[0]  = tap3(corner, top[0], top[1]);
      filtered_left[0] = tap3(corner, left[0], left[1]);
    end else begin
      filtered_top[0]  = tap3(top[0], top[0], top[1]);
      filtered_left[0] = tap3(left[0], left[0], left[1]);
    end
    for (int x = 1; x < TOP_LEN - 1; x++) begin
      filtered_top[x] = tap3(top[x-1], top[x], top[x+1]);
    end
    filtered_top[TOP_LEN-1] = tap3(top[TOP_LEN-2], top[TOP_LEN-1], top[TOP_LEN-1]);
    for (int y = 1; y < SIDE - 1; y++) begin
      filtered_left[y] = tap3(left[y-1], left[y], left[y+1]);
    end
    filtered_left[SIDE-1] = tap3(left[SIDE-2], left[SIDE-1], left[SIDE-1]);
    if (avail_top && avail_left) begin
      filtered_corner = tap3(top[0], corner, left[0]);
    end else if (avail_top) begin
      filtered_corner = tap3(corner, corner, top[0]);
    end else if (avail_left) begin
      filtered_corner = tap3(corner, corner, left[0]);
    end else begin
      filtered_corner = corner;
    end
  end

  always_comb begin
    for (int y = 0; y < SIDE; y++) begin
      edge_value[SIDE-1-y] = filtered_left[y];
    end
    edge_value[EDGE_CORNER] = filtered_corner;
    for (int x = 0; x < TOP_LEN; x++) begin
      edge_value[EDGE_TOP+x] = filtered_top[x];
    end
  end

  // two-tap and three-tap arrays, the ends repeat the last sample
  always_comb begin
    for (int i = 0; i < EDGE_LEN - 1; i++) begin
      two_tap[i] = tap2(edge1_r[i], edge1_r[i+1]);
    end
    three_tap[0] = tap3(edge1_r[0], edge1_r[0], edge1_r[1]);
    for (int i = 1; i < EDGE_LEN - 1; i++) begin
      three_tap[i] = tap3(edge1_r[i-1], edge1_r[i], edge1_r[i+1]);
    end
    three_tap[EDGE_LEN-1] = tap3(edge1_r[EDGE_LEN-2], edge1_r[EDGE_LEN-1], edge1_r[EDGE_LEN-1]);
    sum_top               = '0;
    sum_left              = '0;
    for (int i = 0; i < SIDE; i++) begin
      sum_top  = sum_top + ROW_SUM_W'(edge1_r[EDGE_TOP+i]);
      sum_left = sum_left + ROW_SUM_W'(edge1_r[i]);
    end
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      half_r   <= 1'b0;
      blk_r    <= '0;
      busy_r   <= '0;
      full_r   <= '0;
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
    end else begin
      valid1_r <= start;
      valid2_r <= valid1_r;
      busy_r   <= busy_r & ~i_set_release;
      full_r   <= full_r & ~i_set_release;
      if (start) begin
        busy_r[blk_r[0]] <= 1'b1;
        blk_r            <= blk_r + 1'b1;
        if (blk_r == 2'd3) begin
          half_r <= !half_r;
        end
      end
      if (valid2_r) begin
        full_r[set2_r] <= 1'b1;
      end
    end
  end

  // stage 1
  always_ff @(posedge i_clk) begin
    if (start) begin
      set1_r          <= blk_r[0];
      edge1_r         <= edge_value;
      avail_top1_r    <= avail_top;
      avail_left1_r   <= avail_left;
      avail_corner1_r <= avail_corner;
    end
  end

  // stage 2 writes the taps, stage 3 the dc
  assign dc_both = (ROW_SUM_W + 2)'(sum_top2_r) + (ROW_SUM_W + 2)'(sum_left2_r) + 8;
  assign dc_top  = (ROW_SUM_W + 1)'(sum_top2_r) + 4;
  assign dc_left = (ROW_SUM_W + 1)'(sum_left2_r) + 4;

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      set_r[set1_r].border <= edge1_r;
      set_r[set1_r].two_tap <= two_tap;
      set_r[set1_r].three_tap <= three_tap;
      set_r[set1_r].modes <= {
        avail_left1_r,
        avail_top1_r,
        {3{avail_top1_r && avail_left1_r && avail_corner1_r}},
        avail_top1_r,
        1'b1,
        avail_left1_r,
        avail_top1_r
      };
      set2_r <= set1_r;
      avail_top2_r <= avail_top1_r;
      avail_left2_r <= avail_left1_r;
      sum_top2_r <= sum_top;
      sum_left2_r <= sum_left;
    end
    if (valid2_r) begin
      if (avail_top2_r && avail_left2_r) begin
        set_r[set2_r].dc <= pix_t'(dc_both >> 4);
      end else if (avail_top2_r) begin
        set_r[set2_r].dc <= pix_t'(dc_top >> 3);
      end else if (avail_left2_r) begin
        set_r[set2_r].dc <= pix_t'(dc_left >> 3);
      end else begin
        set_r[set2_r].dc <= 8'd128;
      end
    end
  end

  assign o_set_full = full_r;
  assign o_idle     = (busy_r == '0) && !valid1_r && !valid2_r;
  assign o_busy     = start || valid1_r || valid2_r;

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      o_set[s] = set_r[s];
    end
  end

`ifndef SYNTHESIS
  a_full_implies_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (full_r & ~busy_r) == '0)
  else $error("reference set full but not reserved");

  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_set_release & ~full_r) == '0)
  else $error("reference set released before it was filled");
`endif

endmodule
