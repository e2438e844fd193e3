module fv_cabac_merge
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_flush,
    input logic                        i_coded_valid,
    input coded_t                      i_coded,
    input logic                        i_byp_valid,
    input logic   [BYP_LANE_CNT_W-1:0] i_byp_count,
    input logic   [     BYP_LANES-1:0] i_byp_bins,
    input logic                        i_credit_ok
);

  localparam int unsigned INDEX_W = 8;

  logic                          coded_pop;
  logic                          byp_pop;
  logic                          seg_valid;
  segment_t                      seg;
  logic                          idle;
  logic                          busy;

  // Only bypass bin number marked is a one. The marker is a register with no reset that only
  // keeps its value, so the solver picks it once for the whole trace. Because the merge never
  // looks at bin values, a bin moved out of order would show as the marker out of place.
  logic     [       INDEX_W-1:0] marked;

  logic                          past_r = 1'b0;
  logic                          live_r;
  logic                          coded_valid_r;
  logic                          coded_pop_r;
  coded_t                        coded_r;
  logic                          byp_valid_r;
  logic                          byp_pop_r;
  logic     [BYP_LANE_CNT_W-1:0] byp_count_r;
  logic     [     BYP_LANES-1:0] byp_bins_r;
  logic     [       INDEX_W-1:0] in_index_r;
  logic     [       INDEX_W-1:0] out_index_r;
  logic     [   BYP_COUNT_W-1:0] owed_r;
  logic     [REG_LANE_CNT_W-1:0] next_lane_r;

  logic     [       INDEX_W-1:0] out_index_nxt;
  logic     [   BYP_COUNT_W-1:0] owed_nxt;
  logic     [REG_LANE_CNT_W-1:0] next_lane_nxt;
  logic                          order_ok;
  logic                          values_ok;
  logic                          fields_ok;
  logic                          token_ok;
  logic                          pop_ok;
  logic                          head_token;
  logic     [      IRANGE_W-1:0] range_seen_r;
  logic     [      IRANGE_W-1:0] range_seen_nxt;

  // the tracking state once the segment in flight is counted
  logic     [       INDEX_W-1:0] issued_index;
  logic     [   BYP_COUNT_W-1:0] issued_owed;
  logic     [REG_LANE_CNT_W-1:0] issued_lane;
  logic     [      IRANGE_W-1:0] issued_range;
  logic                          buffer_ok;
  logic                          state_ok;

  alr_cabac_merge u_merge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_coded_valid(i_coded_valid),
      .o_coded_pop  (coded_pop),
      .i_coded      (i_coded),
      .i_byp_valid  (i_byp_valid),
      .o_byp_pop    (byp_pop),
      .i_byp_count  (i_byp_count),
      .i_byp_bins   (i_byp_bins),
      .i_credit_ok  (i_credit_ok),
      .o_seg_valid  (seg_valid),
      .o_seg        (seg),
      .o_idle       (idle),
      .o_busy       (busy)
  );

  // inputs behave as fifo heads: groups of bins only, held until taken
  always_ff @(posedge i_clk) begin
    marked <= marked;
  end

  always_ff @(posedge i_clk) begin
    past_r        <= 1'b1;
    live_r        <= i_rst_n;
    coded_valid_r <= i_coded_valid;
    coded_pop_r   <= coded_pop;
    coded_r       <= i_coded;
    byp_valid_r   <= i_byp_valid;
    byp_pop_r     <= byp_pop;
    byp_count_r   <= i_byp_count;
    byp_bins_r    <= i_byp_bins;
  end

  // slice tokens of any kind and content between the groups
  always_comb begin
    if (!past_r) begin
      assume (!i_rst_n);
    end
    assume (!i_flush);
    if (i_coded.kind == SEG_BINS) begin
      assume ((i_coded.count != '0) && (32'(i_coded.count) <= SEG_SLOTS));
    end
    assume ((i_byp_count != '0) && (32'(i_byp_count) <= BYP_LANES));
    if (past_r && i_rst_n && coded_valid_r && !coded_pop_r) begin
      assume (i_coded_valid && (i_coded == coded_r));
    end
    if (past_r && i_rst_n && byp_valid_r && !byp_pop_r) begin
      assume (i_byp_valid && (i_byp_count == byp_count_r) && (i_byp_bins == byp_bins_r));
    end
    for (int lane = 0; lane < BYP_LANES; lane++) begin
      if (lane < 32'(i_byp_count)) begin
        assume (i_byp_bins[lane] == (INDEX_W'(32'(in_index_r) + lane) == marked));
      end
    end
  end

  assign head_token = coded_r.kind != SEG_BINS;

  // The segment leaves one cycle after its issue, so it is checked against the group held
  // then. Every bypass run must continue the bypass stream, a regular bin may follow only
  // once the bypass bins of the bin before it are all out, and the regular bins of a group
  // leave once each, in lane order. Each regular bin keeps the range, shift and LPS flag of its
  // result, a bypass run takes the range left by the regular bin before it, and a segment holds
  // at most eight bypass bins.
  always_comb begin
    logic        [BYP_COUNT_W-1:0] owed;
    logic        [    INDEX_W-1:0] position;
    int unsigned                   bypass_total;
    logic                          finished;
    order_ok      = 1'b1;
    values_ok     = 1'b1;
    owed          = owed_r;
    position      = out_index_r;
    next_lane_nxt = next_lane_r;
    finished      = 1'b0;

    fields_ok     = seg.lead_range == range_seen_r;
    bypass_total  = 0;
    for (int run = 0; run < SEG_RUNS; run++) begin
      bypass_total = bypass_total + 32'(seg.run_length[run]);
      fields_ok &= (seg.run_bins[run] >> seg.run_length[run]) == '0;
    end
    fields_ok &= bypass_total <= SEG_BYPASS;
    range_seen_nxt = range_seen_r;

    // A token leaves alone, once the group before it is out, with the kind and content it came
    // with and without bins. It moves no bypass bin, and the slice start sets the range back.
    token_ok       = (seg.kind == coded_r.kind) && (seg.slice == coded_r.slice);
    token_ok &= (seg.pcm == coded_r.pcm) && (seg.pcm_last == coded_r.pcm_last);
    if (head_token) begin
      token_ok &= (owed == '0) && (next_lane_r == '0);
      token_ok &= (seg.slot_valid == '0) && (bypass_total == 0) && (seg.bin_total == '0);
      token_ok &= (seg.flush == '0) && !seg.stop && !seg.mb_end;
      fields_ok = 1'b1;
      if (coded_r.kind == SEG_START) begin
        range_seen_nxt = IRANGE_INIT;
      end
      finished = 1'b1;
    end else begin
      order_ok &= BYP_COUNT_W'(seg.run_length[0]) <= owed;
      owed = owed - BYP_COUNT_W'(seg.run_length[0]);
      for (int bin = 0; bin < SEG_BYPASS; bin++) begin
        if (bin < 32'(seg.run_length[0])) begin
          values_ok &= seg.run_bins[0][32'(seg.run_length[0])-1-bin] == (position == marked);
          position = position + 1'b1;
        end
      end
      for (int lane = 0; lane < SEG_SLOTS; lane++) begin
        if (seg.slot_valid[lane]) begin
          order_ok &= (owed == '0) && (32'(next_lane_nxt) == lane);
          order_ok &= BYP_COUNT_W'(seg.run_length[lane+1]) <= coded_r.results[lane].tag.bypass_count;
          owed = coded_r.results[lane].tag.bypass_count - BYP_COUNT_W'(seg.run_length[lane+1]);
          next_lane_nxt = next_lane_nxt + 1'b1;
          fields_ok &= seg.lps[lane] == coded_r.results[lane].lps;
          fields_ok &= seg.range[lane] == coded_r.results[lane].range;
          fields_ok &= seg.range_next[lane] == coded_r.results[lane].range_next;
          fields_ok &= seg.shift[lane] == coded_r.results[lane].shift;
          fields_ok &= seg.flush[lane] == ((coded_r.results[lane].kind == KIND_TERMINATE)
                                         && coded_r.results[lane].bin);
          range_seen_nxt = coded_r.results[lane].range_next;
          for (int bin = 0; bin < SEG_BYPASS; bin++) begin
            if (bin < 32'(seg.run_length[lane+1])) begin
              values_ok &= seg.run_bins[lane+1][32'(seg.run_length[lane+1])-1-bin] == (position == marked);
              position = position + 1'b1;
            end
          end
        end else begin
          order_ok &= seg.run_length[lane+1] == '0;
          fields_ok &= !seg.flush[lane];
        end
      end
      if ((owed == '0) && (next_lane_nxt == coded_r.count)) begin
        next_lane_nxt = '0;
        finished      = 1'b1;
      end
    end
    owed_nxt      = owed;
    out_index_nxt = position;

    // the head leaves the queue with its last segment and never before
    pop_ok        = coded_pop_r == finished;
  end

  // The merge moves its own state when it issues, a cycle before the segment is checked, so
  // it is compared with the tracking state advanced over the segment in flight.
  always_comb begin
    issued_index = seg_valid ? out_index_nxt : out_index_r;
    issued_owed  = seg_valid ? owed_nxt : owed_r;
    issued_lane  = seg_valid ? next_lane_nxt : next_lane_r;
    issued_range = seg_valid ? range_seen_nxt : range_seen_r;
    state_ok     = 32'(u_merge.buffer_count_r) <= BYP_BUFFER;
    state_ok &= 32'(u_merge.lane_r) <= SEG_SLOTS;
    state_ok &= INDEX_W'(in_index_r - issued_index) == INDEX_W'(u_merge.buffer_count_r);
    state_ok &= issued_owed == u_merge.pend_r;
    state_ok &= 32'(issued_lane) == 32'(u_merge.lane_r);
    state_ok &= issued_range == u_merge.range_r;
    state_ok &= !coded_valid_r || head_token
             || ((coded_r.count != '0) && (32'(coded_r.count) <= SEG_SLOTS));
    state_ok &= !live_r || !coded_pop_r || (coded_valid_r && seg_valid);
    // a group partly taken is still at the head, held since the cycle before
    if (u_merge.lane_r != '0) begin
      state_ok &= coded_valid_r && !coded_pop_r && !head_token;
      state_ok &= (32'(u_merge.lane_r) < 32'(coded_r.count))
               || ((32'(u_merge.lane_r) == 32'(coded_r.count)) && (u_merge.pend_r != '0));
    end else begin
      state_ok &= u_merge.pend_r == '0;
    end
    buffer_ok = 1'b1;
    for (int index = 0; index < BYP_BUFFER; index++) begin
      if (index < 32'(u_merge.buffer_count_r)) begin
        buffer_ok &= u_merge.buffer_r[BYP_BUFFER-1-index]
                  == (INDEX_W'(32'(issued_index) + index) == marked);
      end else begin
        buffer_ok &= !u_merge.buffer_r[BYP_BUFFER-1-index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_index_r   <= '0;
      out_index_r  <= '0;
      owed_r       <= '0;
      next_lane_r  <= '0;
      range_seen_r <= IRANGE_INIT;
    end else begin
      if (byp_pop) begin
        in_index_r <= in_index_r + INDEX_W'(i_byp_count);
      end
      if (seg_valid) begin
        out_index_r  <= out_index_nxt;
        owed_r       <= owed_nxt;
        next_lane_r  <= next_lane_nxt;
        range_seen_r <= range_seen_nxt;
      end
    end
  end

  always_comb begin
    if (past_r && i_rst_n) begin
      assert (state_ok);
      assert (buffer_ok);
      if (seg_valid) begin
        assert (coded_valid_r);
        assert (order_ok);
        assert (values_ok);
        assert (fields_ok);
        assert (token_ok);
        assert (pop_ok);
      end
    end
  end

`ifdef MERGE_PROGRESS
  // Progress of the head. Its work is its bins not yet issued: the run owed and every regular bin
  // from the next lane on with its bypass run, or 1 for a token. A cycle is blocked without the
  // credit, or with a run owed and no bypass bin in the buffer. Every other cycle with a head
  // issues a segment of at least one bin, and the head leaves with the segment that ends its
  // work, so a head of work W leaves within W cycles plus its blocked cycles.
  localparam int unsigned WORK_W = 10;

  logic [WORK_W-1:0] work;
  logic [WORK_W-1:0] work_after;
  logic [WORK_W-1:0] full_work;
  logic [WORK_W-1:0] seg_bins;
  logic              blocked;
  logic [WORK_W-1:0] spent_r;
  logic [      15:0] blocked_r;
  logic [      16:0] age_r;

  function automatic logic [WORK_W-1:0] group_work(coded_t coded, logic [2:0] lane_from,
                                                   logic [BYP_COUNT_W-1:0] owed);
    logic [WORK_W-1:0] total;
    total = WORK_W'(owed);
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      if ((lane >= 32'(lane_from)) && (lane < 32'(coded.count))) begin
        total = total + WORK_W'(coded.results[lane].tag.bypass_count) + 1'b1;
      end
    end
    return total;
  endfunction

  always_comb begin
    if (i_coded.kind != SEG_BINS) begin
      full_work  = WORK_W'(1);
      work       = WORK_W'(1);
      work_after = '0;
    end else begin
      full_work  = group_work(i_coded, '0, '0);
      work       = group_work(i_coded, 3'(u_merge.lane_r), u_merge.pend_r);
      work_after = group_work(i_coded, 3'(u_merge.lane_nxt), u_merge.pend_nxt);
    end
    seg_bins = (i_coded.kind != SEG_BINS) ? WORK_W'(1) : WORK_W'(u_merge.seg_nxt.bin_total);
    blocked  = !i_credit_ok || ((u_merge.pend_r != '0) && (u_merge.buffer_count_r == '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_coded_valid || coded_pop) begin
      spent_r   <= '0;
      blocked_r <= '0;
      age_r     <= '0;
    end else begin
      spent_r   <= spent_r + (u_merge.issue ? seg_bins : '0);
      blocked_r <= blocked_r + 16'(blocked);
      age_r     <= age_r + 1'b1;
    end
  end

  // stalls clear within 65,534 blocked cycles of a head, so the counts do not wrap
  always_comb begin
    assume (blocked_r != '1);
  end

  always_comb begin
    if (past_r && i_rst_n) begin
      // a head that is not blocked issues, and a bypass group is taken while the buffer has room
      if (i_coded_valid && !blocked) begin
        assert (u_merge.issue);
      end
      if (i_byp_valid && (32'(u_merge.buffer_count_r) <= SEG_BYPASS)) begin
        assert (byp_pop);
      end

      // every segment takes bins of the head's work, and the head leaves when it is done
      if (i_coded_valid) begin
        assert ((work != '0) && (work <= full_work));
        assert (spent_r + work == full_work);
        assert ((u_merge.lane_r != '0) || (spent_r == '0));
        assert (32'(age_r) <= 32'(spent_r) + 32'(blocked_r));
        if (u_merge.issue) begin
          assert ((seg_bins != '0) && (seg_bins <= work));
          assert (coded_pop == (seg_bins == work));
          if (!coded_pop) begin
            assert (work_after == work - seg_bins);
          end
        end
      end else begin
        assert ((spent_r == '0) && (blocked_r == '0) && (age_r == '0));
      end
    end
  end
`endif

endmodule
