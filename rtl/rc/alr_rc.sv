module alr_rc
  import alr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    output logic                       o_idle,
    output logic                       o_busy,
    input  job_t       [JOB_SLOTS-1:0] i_jobs,
    input  logic                       i_mb_valid,
    output logic                       o_mb_ready,
    input  cd_mb_t                     i_mb,
    output logic                       o_fd_valid,
    input  logic                       i_fd_ready,
    output logic                       o_chroma_valid,
    input  logic                       i_chroma_ready,
    output loop_mb_t                   o_mb,
    input  logic                       i_bits_valid,
    input  mb_bits_t                   i_bits,
    input  logic                       i_cap_valid,
    output logic                       o_cap_ready,
    input  cap_count_t                 i_cap,
    output logic       [JOB_SLOTS-1:0] o_cap_reached
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = 32;
  localparam int unsigned ROWS_W = MB_Y_W;
  localparam int unsigned PRODUCT_W = SUM_W + ROWS_W;
  localparam int unsigned NORM_W = 64;
  localparam int unsigned LOG_W = 9;
  localparam int unsigned ACT_LOG_W = 7;
  localparam int unsigned AVG_W = 11;
  localparam int unsigned AVG_FRAC = 3;
  localparam int unsigned DIFF_W = 9;
  localparam int unsigned SCALED_W = DIFF_W + 4;
  localparam int unsigned DELTA_W = LOG_W + 4;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned QP_SUM_W = QP_W + 2;
  localparam int unsigned ROW_STAGES = 4;
  localparam logic signed [SCALED_W-1:0] OFFSET_LIMIT = 6;
  localparam logic signed [DELTA_W-1:0] STEP_LIMIT = 6;

  typedef struct packed {
    logic [SUM_W-1:0] row;
    logic [SUM_W-1:0] total;
  } row_sums_t;

  // base-2 logarithm in eighths, by normalizing the value to the top bit
  function automatic logic [LOG_W-1:0] log_eighths(input logic [NORM_W-1:0] value);
    logic [NORM_W-1:0] norm;
    logic [       5:0] zeros;
    norm  = value;
    zeros = '0;
    if (norm[63:32] == '0) begin
      norm     = norm << 32;
      zeros[5] = 1'b1;
    end
    if (norm[63:48] == '0) begin
      norm     = norm << 16;
      zeros[4] = 1'b1;
    end
    if (norm[63:56] == '0) begin
      norm     = norm << 8;
      zeros[3] = 1'b1;
    end
    if (norm[63:60] == '0) begin
      norm     = norm << 4;
      zeros[2] = 1'b1;
    end
    if (norm[63:62] == '0) begin
      norm     = norm << 2;
      zeros[1] = 1'b1;
    end
    if (!norm[63]) begin
      norm     = norm << 1;
      zeros[0] = 1'b1;
    end
    return {~zeros, norm[62:60]};
  endfunction

  // macroblock path
  logic                                   one_valid_r;
  cd_mb_t                                 one_mb_r;
  logic signed [    DIFF_W-1:0]           one_diff_r;
  logic                                   one_advance;
  logic                                   two_valid_r;
  cd_mb_t                                 two_mb_r;
  logic signed [  OFFSET_W-1:0]           two_offset_r;
  logic                                   two_advance;
  logic                                   two_row_ready;
  logic        [     AVG_W-1:0]           avg_r;
  logic        [ ACT_LOG_W-1:0]           act_log;
  logic        [     AVG_W-1:0]           avg_base;
  logic signed [       AVG_W:0]           avg_step;
  logic signed [    DIFF_W-1:0]           diff;
  logic signed [  OFFSET_W-1:0]           offset;
  logic                                   in_rc_enable;
  logic        [           2:0]           one_strength;
  logic                                   two_rc_enable;
  logic        [      QP_W-1:0]           two_qp;
  logic        [      QP_W-1:0]           two_qp_min;
  logic        [      QP_W-1:0]           two_qp_max;

  // fork
  loop_mb_t                               push_mb;
  logic                                   push_ready;
  logic                                   head_valid;
  logic                                   pop;
  logic                                   fd_fire;
  logic                                   chroma_fire;
  logic                                   fd_taken_r;
  logic                                   chroma_taken_r;
  logic        [   COUNT_W-1:0]           count;

  // bit counts
  logic                                   bits_rc_enable;
  logic        [    MB_X_W-1:0]           bits_width;
  logic        [    ROWS_W-1:0]           bits_height;
  logic                                   bits_first;
  logic        [       SUM_W:0]           total_sum;
  logic        [    MB_X_W-1:0]           bits_col;
  logic        [    ROWS_W-1:0]           bits_row;
  logic                                   bits_row_end;
  logic        [    MB_X_W-1:0]           col_r;
  logic        [    ROWS_W-1:0]           row_r;
  logic        [     SUM_W-1:0]           row_sum_r;
  logic        [     SUM_W-1:0]           total_r;
  logic                                   sums_push_r;
  logic                                   sums_ready;
  logic                                   sums_valid;
  row_sums_t                              sums_head;
  logic        [   COUNT_W-1:0]           sums_count;

  // row qp
  logic                                   frame_start;
  logic                                   active_r;
  logic        [     JOB_W-1:0]           frame_job_r;
  logic        [    ROWS_W-1:0]           next_row_r;
  logic        [           1:0][QP_W-1:0] row_qp_r;
  logic        [    ROWS_W-1:0]           frame_height;
  logic        [     SUM_W-1:0]           frame_target;
  logic        [      QP_W-1:0]           frame_qp_min;
  logic        [      QP_W-1:0]           frame_qp_max;
  logic                                   issue;
  logic        [ROW_STAGES-1:0]           stage_valid_r;
  logic        [     SUM_W-1:0]           s1_bits_r;
  logic        [     SUM_W-1:0]           s1_left_r;
  logic        [    ROWS_W-1:0]           s1_rows_r;
  logic                                   s1_over_r;
  logic                                   s1_zero_r;
  logic        [ PRODUCT_W-1:0]           s2_product_r;
  logic        [     LOG_W-1:0]           s2_left_log_r;
  logic                                   s2_over_r;
  logic                                   s2_zero_r;
  logic        [     LOG_W-1:0]           s3_product_log_r;
  logic        [     LOG_W-1:0]           s3_left_log_r;
  logic                                   s3_over_r;
  logic                                   s3_zero_r;
  logic signed [    STEP_W-1:0]           s4_step_r;
  logic signed [    STEP_W-1:0]           step;
  logic signed [  QP_SUM_W-1:0]           row_qp_sum;
  logic        [      QP_W-1:0]           row_qp_new;

  // stage one: activity against the running average
  assign in_rc_enable = i_jobs[i_mb.pos.job].rc_enable;
  assign act_log      = ACT_LOG_W'(log_eighths(NORM_W'(i_mb.activity)));
  assign avg_base     = (i_mb.pos.mb_addr == '0) ? AVG_W'({act_log, 3'b000}) : avg_r;
  assign avg_step     = ($signed({2'b00, act_log, 3'b000}) - $signed({1'b0, avg_base})) >>> 4;
  assign diff         = $signed({1'b0, act_log}) - $signed({1'b0, avg_base[AVG_W-1:AVG_FRAC]});

  assign o_mb_ready   = i_rst_n && !i_flush && (!one_valid_r || one_advance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      one_valid_r <= 1'b0;
    end else if (o_mb_ready) begin
      one_valid_r <= i_mb_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mb_valid && o_mb_ready) begin
      one_mb_r   <= i_mb;
      one_diff_r <= diff;
    end
  end

  // the average moves by a sixteenth of the distance after the offset is taken
  always_ff @(posedge i_clk) begin
    if (i_mb_valid && o_mb_ready && in_rc_enable) begin
      avg_r <= AVG_W'($signed({1'b0, avg_base}) + avg_step);
    end
  end

  // stage two: activity offset
  assign one_strength = i_jobs[one_mb_r.pos.job].aq_strength;

  always_comb begin
    logic signed [SCALED_W-1:0] scaled;
    scaled = ($signed({1'b0, one_strength}) * one_diff_r + SCALED_W'(8)) >>> 4;
    if (scaled > OFFSET_LIMIT) begin
      offset = OFFSET_W'(OFFSET_LIMIT);
    end else if (scaled < -OFFSET_LIMIT) begin
      offset = OFFSET_W'(-OFFSET_LIMIT);
    end else begin
      offset = OFFSET_W'(scaled);
    end
  end

  assign one_advance = one_valid_r && (!two_valid_r || two_advance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      two_valid_r <= 1'b0;
    end else if (!two_valid_r || two_advance) begin
      two_valid_r <= one_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (one_advance) begin
      two_mb_r     <= one_mb_r;
      two_offset_r <= offset;
    end
  end

  // macroblock qp, waiting for its row qp in target mode
  assign two_rc_enable = i_jobs[two_mb_r.pos.job].rc_enable;
  assign two_qp = i_jobs[two_mb_r.pos.job].qp;
  assign two_qp_min = i_jobs[two_mb_r.pos.job].qp_min;
  assign two_qp_max = i_jobs[two_mb_r.pos.job].qp_max;
  assign two_row_ready = !two_rc_enable || (two_mb_r.pos.mb_y < ROWS_W'(2))
      || (two_mb_r.pos.mb_y < next_row_r);
  assign two_advance = two_valid_r && two_row_ready && push_ready;

  always_comb begin
    logic        [    QP_W-1:0] row_qp;
    logic signed [QP_SUM_W-1:0] sum;
    row_qp          = (two_mb_r.pos.mb_y < ROWS_W'(2)) ? two_qp : row_qp_r[two_mb_r.pos.mb_y[0]];
    sum             = $signed({2'b00, row_qp}) + QP_SUM_W'(two_offset_r);

    push_mb         = '0;
    push_mb.cd      = two_mb_r;
    push_mb.reduced = 1'b0;
    if (!two_rc_enable) begin
      push_mb.qp = two_qp;
    end else if (sum < $signed({2'b00, two_qp_min})) begin
      push_mb.qp = two_qp_min;
    end else if (sum > $signed({2'b00, two_qp_max})) begin
      push_mb.qp = two_qp_max;
    end else begin
      push_mb.qp = QP_W'(sum);
    end
  end

  alr_fifo #(
      .WIDTH($bits(loop_mb_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(two_valid_r && two_row_ready),
      .o_ready(push_ready),
      .i_data (push_mb),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (o_mb),
      .o_count(count)
  );

  // fork, the head leaves once both loops have taken it
  assign o_fd_valid     = i_rst_n && head_valid && !fd_taken_r;
  assign o_chroma_valid = i_rst_n && head_valid && !chroma_taken_r;
  assign fd_fire        = o_fd_valid && i_fd_ready;
  assign chroma_fire    = o_chroma_valid && i_chroma_ready;
  assign pop            = head_valid && (fd_taken_r || fd_fire) && (chroma_taken_r || chroma_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fd_taken_r     <= 1'b0;
      chroma_taken_r <= 1'b0;
    end else if (pop) begin
      fd_taken_r     <= 1'b0;
      chroma_taken_r <= 1'b0;
    end else begin
      if (fd_fire) begin
        fd_taken_r <= 1'b1;
      end
      if (chroma_fire) begin
        chroma_taken_r <= 1'b1;
      end
    end
  end

  // bit counts per row and per frame
  assign bits_rc_enable = i_jobs[i_bits.job].rc_enable;
  assign bits_width     = i_jobs[i_bits.job].width_mbs;
  assign bits_height    = i_jobs[i_bits.job].height_mbs;
  assign bits_first     = (i_bits.mb_addr == '0);
  assign bits_col       = bits_first ? '0 : col_r;
  assign bits_row       = bits_first ? '0 : row_r;
  assign bits_row_end   = (bits_col == bits_width - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      col_r       <= '0;
      row_r       <= '0;
      sums_push_r <= 1'b0;
    end else begin
      sums_push_r <= 1'b0;
      if (i_bits_valid && bits_rc_enable) begin
        col_r       <= bits_row_end ? '0 : bits_col + 1'b1;
        row_r       <= bits_row_end ? bits_row + 1'b1 : bits_row;
        sums_push_r <= bits_row_end && (bits_row + ROWS_W'(2) < bits_height);
      end
    end
  end

  // the frame total saturates, which changes no step because the target is below 2^32
  assign total_sum = {1'b0, bits_first ? '0 : total_r} + (SUM_W + 1)'(i_bits.bits);

  always_ff @(posedge i_clk) begin
    if (i_bits_valid && bits_rc_enable) begin
      row_sum_r <= ((bits_col == '0) ? '0 : row_sum_r) + SUM_W'(i_bits.bits);
      total_r   <= total_sum[SUM_W] ? '1 : total_sum[SUM_W-1:0];
    end
  end

  // rows whose counts the row qp of a later row needs, in coding order
  alr_fifo #(
      .WIDTH($bits(row_sums_t)),
      .DEPTH(DEPTH)
  ) u_sums (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(sums_push_r),
      .o_ready(sums_ready),
      .i_data ({row_sum_r, total_r}),
      .o_valid(sums_valid),
      .i_ready(issue),
      .o_data (sums_head),
      .o_count(sums_count)
  );

  // row qp engine, restarted by the first macroblock of each frame
  assign frame_start = two_advance && (two_mb_r.pos.mb_addr == '0);
  assign frame_height = i_jobs[frame_job_r].height_mbs;
  assign frame_target = i_jobs[frame_job_r].target_bits;
  assign frame_qp_min = i_jobs[frame_job_r].qp_min;
  assign frame_qp_max = i_jobs[frame_job_r].qp_max;
  assign issue = active_r && sums_valid && (stage_valid_r == '0) && !frame_start
      && (next_row_r < frame_height);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r      <= 1'b0;
      frame_job_r   <= '0;
      next_row_r    <= '0;
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[ROW_STAGES-2:0], issue};
      if (frame_start) begin
        active_r    <= two_rc_enable;
        frame_job_r <= two_mb_r.pos.job;
        next_row_r  <= ROWS_W'(2);
      end else if (stage_valid_r[ROW_STAGES-1]) begin
        next_row_r <= next_row_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_start && two_rc_enable) begin
      row_qp_r[0] <= two_qp;
      row_qp_r[1] <= two_qp;
    end else if (stage_valid_r[ROW_STAGES-1]) begin
      row_qp_r[next_row_r[0]] <= row_qp_new;
    end
  end

  // s1: what is left of the target and the rows still to code
  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_bits_r <= sums_head.row;
      s1_left_r <= frame_target - sums_head.total;
      s1_rows_r <= frame_height - next_row_r + 1'b1;
      s1_over_r <= sums_head.total >= frame_target;
      s1_zero_r <= sums_head.row == '0;
    end
  end

  // s2: the multiply has this cycle to itself
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[0]) begin
      s2_product_r  <= PRODUCT_W'(s1_bits_r) * PRODUCT_W'(s1_rows_r);
      s2_left_log_r <= log_eighths(NORM_W'(s1_left_r));
      s2_over_r     <= s1_over_r;
      s2_zero_r     <= s1_zero_r;
    end
  end

  // s3
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[1]) begin
      s3_product_log_r <= log_eighths(NORM_W'(s2_product_r));
      s3_left_log_r    <= s2_left_log_r;
      s3_over_r        <= s2_over_r;
      s3_zero_r        <= s2_zero_r;
    end
  end

  // s4: three quarters of the log difference is the qp step
  always_comb begin
    logic signed [DELTA_W-1:0] delta;
    delta = DELTA_W'($signed({1'b0, s3_product_log_r})) - DELTA_W'($signed({1'b0, s3_left_log_r}));
    delta = delta * DELTA_W'(3) + DELTA_W'(2);
    delta = delta >>> 2;
    if (s3_over_r) begin
      step = STEP_W'(STEP_LIMIT);
    end else if (s3_zero_r) begin
      step = STEP_W'(-STEP_LIMIT);
    end else if (delta > STEP_LIMIT) begin
      step = STEP_W'(STEP_LIMIT);
    end else if (delta < -STEP_LIMIT) begin
      step = STEP_W'(-STEP_LIMIT);
    end else begin
      step = STEP_W'(delta);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[2]) begin
      s4_step_r <= step;
    end
  end

  // row qp from the row two above
  always_comb begin
    row_qp_sum = $signed({2'b00, row_qp_r[next_row_r[0]]}) + QP_SUM_W'(s4_step_r);
    if (row_qp_sum < $signed({2'b00, frame_qp_min})) begin
      row_qp_new = frame_qp_min;
    end else if (row_qp_sum > $signed({2'b00, frame_qp_max})) begin
      row_qp_new = frame_qp_max;
    end else begin
      row_qp_new = QP_W'(row_qp_sum);
    end
  end

  // the byte cap is not decided yet (encoding rules, Byte cap): counts are taken and dropped
  logic unused_cap;
  assign o_cap_ready = 1'b1;
  assign o_cap_reached = '0;
  assign unused_cap = ^{i_cap_valid, i_cap};

  assign o_idle = !one_valid_r && !two_valid_r && (count == '0) && !sums_push_r
      && (sums_count == '0) && (stage_valid_r == '0);

  // the clock stops while a macroblock waits for a row count or for both loops
  assign o_busy = (i_mb_valid && o_mb_ready) || one_advance || two_advance || fd_fire
      || chroma_fire || i_bits_valid || sums_push_r || issue || (stage_valid_r != '0);

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_mb_valid && !o_mb_ready |=> i_mb_valid && $stable(
      i_mb
  ))
  else $error("coarse decision changed while stalled");

  a_fd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_fd_valid && !i_fd_ready |=> o_fd_valid && $stable(
      o_mb
  ))
  else $error("fine decision descriptor changed while stalled");

  a_chroma_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_chroma_valid && !i_chroma_ready |=> o_chroma_valid && $stable(
      o_mb
  ))
  else $error("chroma descriptor changed while stalled");

  a_held_until_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (fd_taken_r || chroma_taken_r) |-> head_valid && $stable(
      o_mb
  ))
  else $error("descriptor left before both loops took it");

  a_taken_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(fd_taken_r && chroma_taken_r))
  else $error("descriptor taken by both and still held");

  a_qp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    head_valid |-> (o_mb.qp <= QP_W'(QP_MAX)) && !o_mb.reduced)
  else $error("qp out of range");

  a_fixed_qp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    head_valid && !i_jobs[o_mb.cd.pos.job].rc_enable |-> o_mb.qp == i_jobs[o_mb.cd.pos.job].qp)
  else $error("fixed qp changed");

  a_target_qp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    head_valid && i_jobs[o_mb.cd.pos.job].rc_enable |->
      (o_mb.qp >= i_jobs[o_mb.cd.pos.job].qp_min) && (o_mb.qp <= i_jobs[o_mb.cd.pos.job].qp_max))
  else $error("qp outside the job's bounds");

  a_sums_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) sums_push_r |-> sums_ready)
  else $error("row count queue overflow");

  a_row_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    issue && two_valid_r && two_rc_enable |-> two_mb_r.pos.mb_y + ROWS_W'(1) >= next_row_r)
  else $error("row qp overwritten while its row is in flight");

  a_frame_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    frame_start |-> (stage_valid_r == '0) && !sums_valid)
  else $error("frame started with row counts of another frame pending");
`endif

endmodule
