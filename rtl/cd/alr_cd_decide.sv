module alr_cd_decide
  import alr_pkg::*;
  import alr_cd_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  job_t    [JOB_SLOTS-1:0]              i_jobs,
    input  logic                                 i_mb_start,
    input  mb_pos_t                              i_pos,
    input  logic                                 i_rank_valid,
    input  rank_t                                i_rank,
    input  logic                                 i_mb_valid,
    input  logic    [I16_MODES-1:0][SAD16_W-1:0] i_sad16,
    input  logic    [    ACT_W-1:0]              i_activity,
    output logic                                 o_credit,
    output logic                                 o_mb_valid,
    input  logic                                 i_mb_ready,
    output cd_mb_t                               o_mb,
    output logic                                 o_idle,
    output logic                                 o_busy
);

  localparam int unsigned BIAS_W = LAMBDA_W + 5;
  localparam int unsigned SIZE_W = COST_W + 1;

  typedef logic [SAD16_W:0] cost16_t;

  // macroblocks started and not yet in the output register
  logic    [ FLIGHT_W-1:0]                      flight_r;
  logic    [   BIAS_W-1:0]                      bias_r;

  // assembly
  logic                                         gather_full_r;
  mb_pos_t                                      gather_pos_r;
  logic    [   BLOCKS-1:0][           2:0]      gather_count_r;
  logic    [   BLOCKS-1:0][CANDIDATES-1:0][3:0] gather_modes_r;
  logic    [   COST_W-1:0]                      gather_cost8_r;
  logic    [I16_MODES-1:0][   SAD16_W-1:0]      gather_sad16_r;
  logic    [    ACT_W-1:0]                      gather_activity_r;

  // hold, best 16x16 mode found
  logic                                         hold_valid_r;
  mb_pos_t                                      hold_pos_r;
  logic    [   BLOCKS-1:0][           2:0]      hold_count_r;
  logic    [   BLOCKS-1:0][CANDIDATES-1:0][3:0] hold_modes_r;
  logic    [   SIZE_W-1:0]                      hold_cost8_r;
  cost16_t                                      hold_best16_r;
  logic    [          1:0]                      hold_mode16_r;
  logic    [    ACT_W-1:0]                      hold_activity_r;

  logic                                         out_valid_r;
  cd_mb_t                                       out_mb_r;

  logic                                         gather_to_hold;
  logic                                         hold_to_out;
  logic    [I16_MODES-1:0]                      modes16;
  cost16_t [I16_MODES-1:0]                      cost16;
  cost16_t                                      best_low;
  cost16_t                                      best_high;
  logic                                         pick_low;
  logic                                         pick_high;
  cost16_t                                      best16;
  logic    [          1:0]                      mode16;
  logic    [   COST_W-1:0]                      cost8_base;

  assign hold_to_out    = hold_valid_r && (!out_valid_r || i_mb_ready);
  assign gather_to_hold = gather_full_r && (!hold_valid_r || hold_to_out);

  // flight count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      flight_r <= '0;
    end else if (i_mb_start && !hold_to_out) begin
      flight_r <= flight_r + 1'b1;
    end else if (hold_to_out && !i_mb_start) begin
      flight_r <= flight_r - 1'b1;
    end
  end

  assign o_credit = (flight_r < FLIGHT_W'(2));

  always_ff @(posedge i_clk) begin
    if (i_mb_start) begin
      bias_r <= {lambda(i_jobs[i_pos.job].qp), 5'b00000};
    end
  end

  // assembly of the ranked blocks
  // the sum starts at 32 * lambda and is tripled in the hold stage, which gives the
  // 3 * sum8 + 96 * lambda of the block-size rule
  assign cost8_base = (i_rank.blk == 2'd0) ? COST_W'(bias_r) : gather_cost8_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gather_full_r <= 1'b0;
    end else if (i_rank_valid && (i_rank.blk == 2'd3)) begin
      gather_full_r <= 1'b1;
    end else if (gather_to_hold) begin
      gather_full_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rank_valid) begin
      gather_count_r[i_rank.blk] <= i_rank.count;
      gather_modes_r[i_rank.blk] <= i_rank.modes;
      gather_cost8_r             <= cost8_base + COST_W'(i_rank.best);
      if (i_rank.blk == 2'd0) begin
        gather_pos_r <= i_pos;
      end
    end
    if (i_mb_valid) begin
      gather_sad16_r    <= i_sad16;
      gather_activity_r <= i_activity;
    end
  end

  // best 16x16 mode, unavailable modes cost more than any sad, ties in the order dc, vertical,
  // horizontal, plane
  always_comb begin
    modes16                 = '0;
    modes16[I16_VERTICAL]   = gather_pos_r.avail_b;
    modes16[I16_HORIZONTAL] = gather_pos_r.avail_a;
    modes16[I16_DC]         = 1'b1;
    modes16[I16_PLANE]      = gather_pos_r.avail_a && gather_pos_r.avail_b && gather_pos_r.avail_d;
    for (int m = 0; m < I16_MODES; m++) begin
      cost16[m] = {!modes16[m], gather_sad16_r[m]};
    end
    pick_low  = (cost16[I16_DC] <= cost16[I16_VERTICAL]);
    pick_high = (cost16[I16_HORIZONTAL] <= cost16[I16_PLANE]);
    best_low  = pick_low ? cost16[I16_DC] : cost16[I16_VERTICAL];
    best_high = pick_high ? cost16[I16_HORIZONTAL] : cost16[I16_PLANE];
    if (best_low <= best_high) begin
      best16 = best_low;
      mode16 = pick_low ? I16_DC : I16_VERTICAL;
    end else begin
      best16 = best_high;
      mode16 = pick_high ? I16_HORIZONTAL : I16_PLANE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r <= 1'b0;
    end else if (gather_to_hold) begin
      hold_valid_r <= 1'b1;
    end else if (hold_to_out) begin
      hold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gather_to_hold) begin
      hold_pos_r      <= gather_pos_r;
      hold_count_r    <= gather_count_r;
      hold_modes_r    <= gather_modes_r;
      hold_cost8_r    <= SIZE_W'(gather_cost8_r) + {gather_cost8_r, 1'b0};
      hold_best16_r   <= best16;
      hold_mode16_r   <= mode16;
      hold_activity_r <= gather_activity_r;
    end
  end

  // block size
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (hold_to_out) begin
      out_valid_r <= 1'b1;
    end else if (i_mb_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_to_out) begin
      out_mb_r.pos        <= hold_pos_r;
      out_mb_r.i16        <= ({hold_best16_r, 1'b0} <= hold_cost8_r);
      out_mb_r.i16_mode   <= hold_mode16_r;
      out_mb_r.cand_count <= hold_count_r;
      out_mb_r.cand_mode  <= hold_modes_r;
      out_mb_r.activity   <= hold_activity_r;
    end
  end

  assign o_mb_valid = i_rst_n && out_valid_r;
  assign o_mb       = out_mb_r;
  assign o_idle     = (flight_r == '0) && !gather_full_r && !hold_valid_r && !out_valid_r;

  // a macroblock waiting for alr_rc needs no clock, its ready wakes the unit
  assign o_busy     = gather_to_hold || hold_to_out || (out_valid_r && i_mb_ready);

`ifndef SYNTHESIS
  a_mb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_mb_valid && !i_mb_ready |=> o_mb_valid && $stable(
      o_mb
  ))
  else $error("coarse decision output changed while stalled");

  a_flight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) flight_r <= FLIGHT_W'(2))
  else $error("more than two macroblocks in flight");

  a_assembly_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rank_valid |-> !gather_full_r)
  else $error("ranked block overwrites a complete macroblock");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_mb_valid |-> (o_mb.pos.mb_x < i_jobs[o_mb.pos.job].width_mbs)
                && (o_mb.pos.mb_y < i_jobs[o_mb.pos.job].height_mbs)
                && (o_mb.pos.mb_addr < i_jobs[o_mb.pos.job].frame_mbs)
                && (o_mb.pos.last_in_row == (o_mb.pos.mb_x == i_jobs[o_mb.pos.job].width_mbs - 1'b1))
                && (!o_mb.pos.avail_a || o_mb.pos.mb_x != '0)
                && (!o_mb.pos.avail_b || o_mb.pos.mb_y != '0)
                && (!o_mb.pos.avail_c || (o_mb.pos.mb_y != '0 && !o_mb.pos.last_in_row))
                && (!o_mb.pos.avail_d || (o_mb.pos.avail_a && o_mb.pos.avail_b)))
  else $error("macroblock position out of range");

  a_i16_mode_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_mb_valid |-> ((o_mb.i16_mode != I16_VERTICAL) || o_mb.pos.avail_b)
                && ((o_mb.i16_mode != I16_HORIZONTAL) || o_mb.pos.avail_a)
                && ((o_mb.i16_mode != I16_PLANE) || o_mb.pos.avail_d))
  else $error("unavailable 16x16 mode chosen");

  for (genvar b = 0; b < BLOCKS; b++) begin : g_check
    for (genvar r = 0; r < CANDIDATES; r++) begin : g_rank
      a_cand_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        o_mb_valid |-> (32'(r) < 32'(o_mb.cand_count[b])) ? (o_mb.cand_mode[b][r] < 4'(I8_MODES))
                                                          : (o_mb.cand_mode[b][r] == 4'd15))
      else $error("block %0d candidate %0d out of range", b, r);
    end
  end
`endif

endmodule
