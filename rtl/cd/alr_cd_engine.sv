module alr_cd_engine
  import alr_pkg::*;
  import alr_cd_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_flush,
    input  logic     [   HALVES-1:0]                             i_half_loaded,
    input  logic     [   HALVES-1:0]                             i_half_ready,
    input  mb_src_t  [   HALVES-1:0]                             i_src,
    input  line_t    [   HALVES-1:0]                             i_left,
    input  line_t    [   HALVES-1:0]                             i_top,
    input  mb_pos_t  [   HALVES-1:0]                             i_pos,
    input  logic     [   HALVES-1:0][ BLOCKS-1:0][BLK_SUM_W-1:0] i_blk_sum,
    input  mb_ref_t  [   HALVES-1:0]                             i_mb_ref,
    input  logic     [     SETS-1:0]                             i_set_full,
    input  blk_ref_t [     SETS-1:0]                             i_set,
    input  logic                                                 i_credit,
    output logic     [   HALVES-1:0]                             o_half_release,
    output logic     [     SETS-1:0]                             o_set_release,
    output logic                                                 o_mb_start,
    output mb_pos_t                                              o_pos,
    output logic                                                 o_blk_valid,
    output logic     [          1:0]                             o_blk,
    output logic     [ I8_MODES-1:0][ SAD8_W-1:0]                o_sad8,
    output logic     [ I8_MODES-1:0]                             o_modes,
    output logic                                                 o_mb_valid,
    output logic     [I16_MODES-1:0][SAD16_W-1:0]                o_sad16,
    output logic     [    ACT_W-1:0]                             o_activity,
    output logic                                                 o_idle,
    output logic                                                 o_busy
);

  localparam int unsigned SUMS = I8_MODES + I16_MODES + 1;
  localparam int unsigned SUM_ACTIVITY = I8_MODES + I16_MODES;
  localparam int unsigned PAIRS = BLK_SIZE / 2;
  localparam int unsigned PAIR_W = PIX_W + 1;

  typedef logic [PAIR_W-1:0] pair_t;

  // issue
  logic                                    active_r;
  logic                                    half_r;
  logic     [          1:0]                blk_r;
  logic     [          2:0]                y_r;
  logic                                    row_go;
  logic                                    start_ok;
  row_tag_t                                tag;
  mb_pos_t                                 pos_r;
  logic                                    mb_start_r;

  // plane and source row
  logic                                    p_valid_r;
  logic                                    p_half_r;
  row_tag_t                                p_tag_r;
  plane_t                                  plane_row_r;

  logic                                    a_valid_r;
  row_tag_t                                a_tag_r;
  row8_t                                   a_src_r;
  row8_t                                   a_vertical_r;
  row8_t                                   a_plane_r;
  pix_t                                    a_horizontal_r;
  pix_t                                    a_dc_r;
  pix_t                                    a_mean_r;

  // absolute differences, pairwise
  logic                                    t_valid_r;
  row_tag_t                                t_tag_r;
  logic     [ I8_MODES-1:0]                t_modes_r;
  pair_t    [     SUMS-1:0][    PAIRS-1:0] t_pair_r;

  // row sums
  logic                                    c_valid_r;
  row_tag_t                                c_tag_r;
  logic     [ I8_MODES-1:0]                c_modes_r;
  logic     [     SUMS-1:0][ROW_SUM_W-1:0] c_sum_r;

  // accumulators
  logic     [ I8_MODES-1:0][   SAD8_W-1:0] sad8_r;
  logic     [I16_MODES-1:0][  SAD16_W-1:0] sad16_r;
  logic     [    ACT_W-1:0]                activity_r;
  logic     [ I8_MODES-1:0]                modes_r;
  logic     [          1:0]                blk_done_r;
  logic                                    blk_valid_r;
  logic                                    mb_valid_r;

  mb_src_t                                 src;
  logic     [          3:0]                line;
  row8_t                                   plane;
  logic     [BLK_SUM_W-1:0]                mean_sum;
  blk_ref_t                                set;
  pix_t     [ I8_MODES-1:0][ BLK_SIZE-1:0] pred8;
  pix_t     [I16_MODES-1:0][ BLK_SIZE-1:0] pred16;
  pix_t     [     SUMS-1:0][ BLK_SIZE-1:0] diff;
  pair_t    [     SUMS-1:0][    PAIRS-1:0] pair;
  logic     [     SUMS-1:0][ROW_SUM_W-1:0] row_sum;

  function automatic pix_t abs_diff(input pix_t a, input pix_t b);
    return (a >= b) ? a - b : b - a;
  endfunction

  // issue one row per cycle
  assign start_ok = i_half_loaded[half_r] && i_half_ready[half_r] && i_set_full[0] && i_credit;
  assign row_go   = !i_flush && (active_r ? ((y_r != '0) || i_set_full[blk_r[0]]) : start_ok);

  always_comb begin
    tag          = '0;
    tag.blk      = blk_r;
    tag.y        = y_r;
    tag.mb_first = (blk_r == 2'd0) && (y_r == 3'd0);
    tag.blk_last = (y_r == 3'd7);
    tag.mb_last  = (blk_r == 2'd3) && (y_r == 3'd7);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r   <= 1'b0;
      half_r     <= 1'b0;
      blk_r      <= '0;
      y_r        <= '0;
      p_valid_r  <= 1'b0;
      mb_start_r <= 1'b0;
    end else begin
      p_valid_r  <= row_go;
      mb_start_r <= row_go && tag.mb_first;
      if (row_go) begin
        y_r <= y_r + 1'b1;
        if (tag.blk_last) begin
          blk_r <= blk_r + 1'b1;
        end
        if (tag.mb_last) begin
          active_r <= 1'b0;
          half_r   <= !half_r;
        end else begin
          active_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_go) begin
      p_tag_r  <= tag;
      p_half_r <= half_r;
      if (y_r == '0) begin
        plane_row_r <= i_mb_ref[half_r].base[blk_r];
      end else begin
        plane_row_r <= plane_row_r + plane_t'(i_mb_ref[half_r].grad_y);
      end
      if (tag.mb_first) begin
        pos_r <= i_pos[half_r];
      end
    end
  end

  // stage p: plane samples, source and 16x16 references of the row
  assign src      = i_src[p_half_r];
  assign line     = {p_tag_r.blk[1], p_tag_r.y};
  assign mean_sum = i_blk_sum[p_half_r][p_tag_r.blk] + BLK_SUM_W'(32);

  always_comb begin
    plane_t value;
    for (int x = 0; x < BLK_SIZE; x++) begin
      value = (plane_row_r + i_mb_ref[p_half_r].step[x]) >>> 5;
      if (value < 0) begin
        plane[x] = '0;
      end else if (value > 255) begin
        plane[x] = 8'd255;
      end else begin
        plane[x] = pix_t'(value);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= p_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_valid_r) begin
      a_tag_r        <= p_tag_r;
      a_plane_r      <= plane;
      a_horizontal_r <= i_left[p_half_r][line];
      a_dc_r         <= i_mb_ref[p_half_r].dc;
      a_mean_r       <= pix_t'(mean_sum >> 6);
      for (int x = 0; x < BLK_SIZE; x++) begin
        a_src_r[x]      <= src[line][p_tag_r.blk[0]*BLK_SIZE+x];
        a_vertical_r[x] <= i_top[p_half_r][p_tag_r.blk[0]*BLK_SIZE+x];
      end
    end
  end

  // stage a: predictions and absolute differences
  assign set = i_set[a_tag_r.blk[0]];

  for (genvar m = 0; m < I8_MODES; m++) begin : g_mode
    for (genvar x = 0; x < BLK_SIZE; x++) begin : g_x
      pix_t [BLK_SIZE-1:0] by_row;
      for (genvar y = 0; y < BLK_SIZE; y++) begin : g_y
        localparam int TAP = i8_tap(m, x, y);
        localparam int KIND = TAP >> 5;
        localparam int INDEX = TAP & 31;
        if (KIND == int'(TAP_EDGE)) begin : g_edge
          assign by_row[y] = set.border[INDEX];
        end else if (KIND == int'(TAP_TWO)) begin : g_two
          assign by_row[y] = set.two_tap[INDEX];
        end else if (KIND == int'(TAP_THREE)) begin : g_three
          assign by_row[y] = set.three_tap[INDEX];
        end else begin : g_dc
          assign by_row[y] = set.dc;
        end
      end
      assign pred8[m][x] = by_row[a_tag_r.y];
    end
  end

  always_comb begin
    for (int x = 0; x < BLK_SIZE; x++) begin
      pred16[I16_VERTICAL][x]   = a_vertical_r[x];
      pred16[I16_HORIZONTAL][x] = a_horizontal_r;
      pred16[I16_DC][x]         = a_dc_r;
      pred16[I16_PLANE][x]      = a_plane_r[x];
    end
    for (int x = 0; x < BLK_SIZE; x++) begin
      for (int m = 0; m < I8_MODES; m++) begin
        diff[m][x] = abs_diff(a_src_r[x], pred8[m][x]);
      end
      for (int m = 0; m < I16_MODES; m++) begin
        diff[I8_MODES+m][x] = abs_diff(a_src_r[x], pred16[m][x]);
      end
      diff[SUM_ACTIVITY][x] = abs_diff(a_src_r[x], a_mean_r);
    end
    for (int s = 0; s < SUMS; s++) begin
      for (int j = 0; j < PAIRS; j++) begin
        pair[s][j] = pair_t'(diff[s][2*j]) + pair_t'(diff[s][2*j+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      t_valid_r <= 1'b0;
    end else begin
      t_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      t_tag_r   <= a_tag_r;
      t_modes_r <= set.modes;
      t_pair_r  <= pair;
    end
  end

  // stage t: row sums
  always_comb begin
    for (int s = 0; s < SUMS; s++) begin
      row_sum[s] = (ROW_SUM_W'(t_pair_r[s][0]) + ROW_SUM_W'(t_pair_r[s][1]))
          + (ROW_SUM_W'(t_pair_r[s][2]) + ROW_SUM_W'(t_pair_r[s][3]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= t_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t_valid_r) begin
      c_tag_r   <= t_tag_r;
      c_modes_r <= t_modes_r;
      c_sum_r   <= row_sum;
    end
  end

  // stage c: accumulate over the block and the macroblock
  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      for (int m = 0; m < I8_MODES; m++) begin
        if (c_tag_r.y == '0) begin
          sad8_r[m] <= SAD8_W'(c_sum_r[m]);
        end else begin
          sad8_r[m] <= sad8_r[m] + SAD8_W'(c_sum_r[m]);
        end
      end
      for (int m = 0; m < I16_MODES; m++) begin
        if (c_tag_r.mb_first) begin
          sad16_r[m] <= SAD16_W'(c_sum_r[I8_MODES+m]);
        end else begin
          sad16_r[m] <= sad16_r[m] + SAD16_W'(c_sum_r[I8_MODES+m]);
        end
      end
      if (c_tag_r.mb_first) begin
        activity_r <= ACT_W'(c_sum_r[SUM_ACTIVITY]);
      end else begin
        activity_r <= activity_r + ACT_W'(c_sum_r[SUM_ACTIVITY]);
      end
      if (c_tag_r.blk_last) begin
        modes_r    <= c_modes_r;
        blk_done_r <= c_tag_r.blk;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      blk_valid_r <= 1'b0;
      mb_valid_r  <= 1'b0;
    end else begin
      blk_valid_r <= c_valid_r && c_tag_r.blk_last;
      mb_valid_r  <= c_valid_r && c_tag_r.mb_last;
    end
  end

  // the half is read up to stage p, a reference set up to stage a
  always_comb begin
    o_half_release = '0;
    o_set_release  = '0;
    if (p_valid_r && p_tag_r.mb_last) begin
      o_half_release[p_half_r] = 1'b1;
    end
    if (a_valid_r && a_tag_r.blk_last) begin
      o_set_release[a_tag_r.blk[0]] = 1'b1;
    end
  end

  assign o_mb_start = mb_start_r;
  assign o_pos = pos_r;
  assign o_blk_valid = blk_valid_r;
  assign o_blk = blk_done_r;
  assign o_sad8 = sad8_r;
  assign o_modes = modes_r;
  assign o_mb_valid = mb_valid_r;
  assign o_sad16 = sad16_r;
  assign o_activity = activity_r;
  assign o_idle      = !(active_r || p_valid_r || a_valid_r || t_valid_r || c_valid_r
                        || blk_valid_r || mb_valid_r || mb_start_r);
  assign o_busy      = row_go || p_valid_r || a_valid_r || t_valid_r || c_valid_r || blk_valid_r
                       || mb_valid_r || mb_start_r;

`ifndef SYNTHESIS
  a_set_ready_at_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    row_go && (y_r == '0) |-> i_set_full[blk_r[0]])
  else $error("block issued before its references");

  a_half_ready_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    row_go && tag.mb_first |-> i_half_loaded[half_r] && i_half_ready[half_r])
  else $error("macroblock issued before its half was prepared");

  a_half_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    p_valid_r |-> i_half_loaded[p_half_r])
  else $error("engine reads a half that is not loaded");
`endif

endmodule
