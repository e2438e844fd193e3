// Middle of the join: alr_cabac from the segments of stage 3 to the descriptors the packer takes,
// with stand-ins for the merge, the low update, the emit stage and the packer. The merge
// stand-in issues one slice of segments of free content, each bin coded as one bit, and the
// packer must be handed these bits in order, the stop bit, and the marks and counts of every
// macroblock.
module fv_cabac_join_desc
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
#(
    parameter int unsigned BINS     = 12,
    parameter int unsigned STALLS   = 4,
    parameter int unsigned DEADLINE = 32
) (
    input logic i_clk,

    // taken in the first cycle
    input logic [3:0] i_position
);

  // stages of the low update stand-in
  localparam int unsigned LOW_STAGES = 2;

  logic       first_r = 1'b1;
  logic       rst_n;
  logic [3:0] position_r;

  assign rst_n = !first_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      position_r <= i_position;
    end
  end

  // coder, fed only by the merge stand-in
  logic      out_valid;
  out_item_t out_item;
  logic      bits_valid;
  mb_bits_t  bits;
  logic      verdict_valid;
  logic      verdict_pcm;
  logic      idle;
  logic      busy;
  logic      run_long;
  logic      reg_ready;
  logic      byp_ready;

  alr_cabac #(
      .CONTEXTS       (8),
      .REG_FIFO_DEPTH (2),
      .BYP_FIFO_DEPTH (2),
      .DESC_FIFO_DEPTH(4),
      .HOLD_WORDS     (4)
  ) u_core (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .o_idle         (idle),
      .o_busy         (busy),
      .i_reg_valid    (1'b0),
      .o_reg_ready    (reg_ready),
      .i_reg_count    ('0),
      .i_reg_entries  ('0),
      .i_byp_valid    (1'b0),
      .o_byp_ready    (byp_ready),
      .i_byp_count    ('0),
      .i_byp_bins     ('0),
      .o_out_valid    (out_valid),
      .i_out_ready    (1'b1),
      .o_out_item     (out_item),
      .o_bits_valid   (bits_valid),
      .o_bits         (bits),
      .o_verdict_valid(verdict_valid),
      .o_verdict_pcm  (verdict_pcm),
      .o_run_long     (run_long)
  );

  // the bits of the segments as they are issued, and where each macroblock ends
  logic                     seg_valid;
  segment_t                 seg;
  logic     [    11:0]      seg_bits;
  logic     [     4:0]      seg_length;
  logic     [     4:0]      seg_end;
  logic     [     4:0]      issued_r;
  logic                     followed_r;
  logic     [     3:0]      issued_mbs_r;
  logic     [BINS-1:0][4:0] mb_end_r;
  logic     [     3:0]      stop_mb_r;
  logic                     stopped_r;

  assign seg_valid  = u_core.seg_valid;
  assign seg        = u_core.seg;
  assign seg_bits   = u_core.u_low.chunk;
  assign seg_length = 5'(u_core.u_low.length);
  assign seg_end    = issued_r + seg_length;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      issued_r     <= '0;
      followed_r   <= 1'b0;
      issued_mbs_r <= '0;
      stopped_r    <= 1'b0;
    end else if (seg_valid && (seg.kind == SEG_BINS)) begin
      issued_r <= seg_end;
      if ((5'(position_r) >= issued_r) && (5'(position_r) < seg_end)) begin
        followed_r <= seg_bits[seg_length-1'b1-(5'(position_r)-issued_r)];
      end
      if (seg.stop && (5'(position_r) == seg_end)) begin
        followed_r <= 1'b1;
      end
      if (seg.mb_end) begin
        mb_end_r[issued_mbs_r] <= seg_end;
        issued_mbs_r           <= issued_mbs_r + 1'b1;
      end
      if (seg.stop) begin
        stopped_r <= 1'b1;
        stop_mb_r <= issued_mbs_r;
      end
    end
  end

  // descriptors as the packer takes them
  logic        desc_take;
  desc_t       desc;
  logic  [4:0] desc_bits_r;
  logic  [4:0] desc_after;
  logic  [3:0] marks_r;
  logic  [3:0] commits_r;
  logic        opened_r;
  logic        closed_r;
  logic        stall;
  logic  [7:0] stalls_r;
  logic  [7:0] cycle_r;

  assign desc_take  = u_core.pack_desc_valid && u_core.desc_pop;
  assign desc       = u_core.pack_desc;
  assign desc_after = desc_bits_r + 5'(desc.tail_length);
  assign stall      = u_core.u_merge.stall || u_core.u_pack.stall;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      desc_bits_r <= '0;
      marks_r     <= '0;
      commits_r   <= '0;
      opened_r    <= 1'b0;
      closed_r    <= 1'b0;
      stalls_r    <= '0;
      cycle_r     <= '0;
    end else begin
      if (desc_take) begin
        opened_r <= 1'b1;
        closed_r <= closed_r || (desc.kind == DESC_END);
        if (desc.kind == DESC_BITS) begin
          desc_bits_r <= desc_after;
        end
        if (desc.mark) begin
          marks_r <= marks_r + 1'b1;
        end
      end
      if (verdict_valid) begin
        commits_r <= commits_r + 1'b1;
      end
      stalls_r <= stalls_r + 8'(stall);
      if (cycle_r != '1) begin
        cycle_r <= cycle_r + 1'b1;
      end
    end
  end

  always_comb begin
    assume (32'(stalls_r) + 32'(stall) <= STALLS);
  end

`ifndef JOIN_PROGRESS
  // Invariants for the induction. Every item between the merge and the packer holds the bits
  // from its place in the slice on, oldest first: the descriptor FIFO, the emit stage, the
  // two low stages and the segment of the merge.
  logic [7:0] place;
  logic [3:0] mark;
  logic [1:0] starts;
  logic [1:0] ends;
  logic       stop_left;
  logic       items;
  logic [3:0] waiting;

  function automatic logic bits_ok(logic [TAIL_W-1:0] tail, logic [7:0] first, logic [4:0] length,
                                   logic [4:0] followed_place, logic followed);
    logic [7:0] offset;
    offset = 8'(followed_place) - first;
    return !((8'(followed_place) >= first) && (offset < 8'(length)))
        || (tail[TAIL_W-1-32'(offset)] == followed);
  endfunction

  always_comb begin
    desc_t                  entry;
    seg_info_t              info;
    logic      [TAIL_W-1:0] tail;
    logic      [       4:0] length;
    place     = 8'(desc_bits_r);
    mark      = marks_r;
    starts    = 2'(opened_r);
    ends      = 2'(closed_r);
    stop_left = stopped_r && (place == 8'(issued_r) + 8'd1);
    items     = 1'b0;
    waiting   = '0;

    // descriptors, in the FIFO and then in the emit stage
    for (int slot = 0; slot <= 4; slot++) begin
      logic present;
      if (slot < 4) begin
        present = slot < 32'(u_core.u_desc_fifo.count_r);
        entry   = u_core.u_desc_fifo.mem_r[(32'(u_core.u_desc_fifo.rd_ptr_r)+slot)%4];
      end else begin
        present = u_core.u_emit.desc_valid_r;
        entry   = u_core.u_emit.desc_r;
      end
      if (present) begin
        if (rst_n) assert (entry.kind inside {DESC_START, DESC_BITS, DESC_END});
        if (rst_n) assert (!entry.lead_valid && !entry.align && (ends == '0));
        if (entry.kind != DESC_BITS) begin
          if (rst_n) assert ((entry.tail_length == '0) && (entry.kind == DESC_END || !entry.mark));
        end
        if (entry.kind == DESC_START) begin
          if (rst_n) assert ((starts == '0) && !items && (place == '0));
          starts = starts + 1'b1;
        end else begin
          if (rst_n) assert (starts != '0);
        end
        if (entry.kind == DESC_BITS) begin
          if (rst_n) assert (32'(entry.run_length) == 0);
          if (rst_n) assert (32'(entry.tail_length) <= 13);
          if (rst_n) assert ((entry.tail << entry.tail_length) == '0);
          if (rst_n)
            assert (bits_ok(entry.tail, place, 5'(entry.tail_length), 5'(position_r), followed_r));
          if (rst_n) assert (!stop_left);
          if (rst_n) assert (place + 8'(entry.tail_length) <= 8'(issued_r) + 8'(stopped_r));
          place     = place + 8'(entry.tail_length);
          stop_left = stopped_r && (place == 8'(issued_r) + 8'd1);
          if (stop_left) begin
            if (rst_n) assert (!entry.mark && (mark == stop_mb_r));
          end else if (mark < issued_mbs_r) begin
            if (rst_n) assert (place <= 8'(mb_end_r[mark]));
            if (rst_n) assert (entry.mark == (place == 8'(mb_end_r[mark])));
          end
        end
        if (entry.mark) begin
          if (rst_n)
            assert (((slot < 4) || (entry.kind == DESC_END)) ? (mark < commits_r)
                               : ((mark == commits_r) && u_core.u_emit.bits_valid_r));
          if (entry.kind == DESC_END) begin
            if (rst_n) assert (stopped_r && (mark == stop_mb_r) && (place == 8'(issued_r) + 8'd1));
            if (rst_n)
              assert ((entry.mark_bins[4:0] == issued_r) && (entry.run_length[4:0] == issued_r));
            if (rst_n)
              assert (32'(entry.run_length) == 32'(issued_r) && 32'(entry.mark_bins) == 32'(issued_r));
            ends = ends + 1'b1;
          end else begin
            if (rst_n) assert ((mark < issued_mbs_r) && (place == 8'(mb_end_r[mark])));
            if (rst_n) assert (32'(entry.mark_bins) == 32'(mb_end_r[mark]));
          end
          mark = mark + 1'b1;
        end else begin
          if (rst_n) assert (entry.kind != DESC_END);
        end
        items = 1'b1;
      end
    end

    // what the emit stage has counted
    if (rst_n)
      assert (u_core.u_emit.slice_bins_r
        == 32'(place - 8'(stopped_r && (place == 8'(issued_r) + 8'd1))));

    // chunks in the low stages, oldest first
    for (int stage = LOW_STAGES - 1; stage >= 0; stage--) begin
      if (u_core.u_low.valid_r[stage]) begin
        info   = u_core.u_low.info_r[stage];
        length = 5'(info.shift);
        tail   = TAIL_W'({u_core.u_low.chunk_r[stage], {TAIL_W{1'b0}}} >> info.shift);
        if (rst_n) assert (info.kind inside {SEG_START, SEG_BINS, SEG_END} && (ends == '0));
        if (info.kind != SEG_BINS) begin
          if (rst_n) assert ((u_core.u_low.chunk_r[stage] == '0) && (info.shift == '0));
        end
        if (info.kind == SEG_START) begin
          if (rst_n) assert ((starts == '0) && !items);
          starts = starts + 1'b1;
        end else begin
          if (rst_n) assert (starts != '0);
        end
        if (info.kind == SEG_BINS) begin
          if (rst_n)
            assert ((length != '0) && (32'(info.shift) <= 12) && (32'(info.bin_total) == 32'(info.shift)));
          if (rst_n) assert ((u_core.u_low.chunk_r[stage] >> length) == '0);
          if (rst_n) assert (!stop_left);
          if (rst_n) assert (bits_ok(tail, place, length, 5'(position_r), followed_r));
          if (rst_n) assert (!info.stop || (info.mb_end && (place + 8'(length) == 8'(issued_r))));
          if (rst_n) assert (place + 8'(length) <= 8'(issued_r));
          if (rst_n) assert (!info.stop || !(8'(position_r) == place + 8'(length)) || followed_r);
          place     = place + 8'(length) + 8'(info.stop);
          stop_left = info.stop;
          if (!info.stop && (mark < issued_mbs_r)) begin
            if (rst_n) assert (place <= 8'(mb_end_r[mark]));
            if (rst_n) assert (info.mb_end == (place == 8'(mb_end_r[mark])));
          end
          if (info.mb_end) begin
            waiting = waiting + 1'b1;
            if (rst_n)
              assert ((mark < issued_mbs_r) && (place - 8'(info.stop) == 8'(mb_end_r[mark])));
            if (info.stop) begin
              if (rst_n) assert (mark == stop_mb_r);
            end else begin
              mark = mark + 1'b1;
            end
          end
        end
        if (info.kind == SEG_END) begin
          if (rst_n) assert (stopped_r && (place == 8'(issued_r) + 8'd1));
          ends = ends + 1'b1;
        end
        items = 1'b1;
      end
    end

    // the segment of the merge, not yet counted as issued
    if (u_core.u_merge.seg_valid_r) begin
      if (rst_n) assert (ends == '0);
      if (u_core.u_merge.seg_r.kind == SEG_START) begin
        if (rst_n) assert ((starts == '0) && !items);
        starts = starts + 1'b1;
      end else begin
        if (rst_n) assert (starts != '0);
      end
      if (u_core.u_merge.seg_r.kind == SEG_BINS) begin
        if (rst_n) assert (!stopped_r && (u_core.u_merge.seg_r.bin_total != '0));
        if (rst_n) assert (!u_core.u_merge.seg_r.stop || u_core.u_merge.seg_r.mb_end);
      end else begin
        if (rst_n) assert (u_core.u_merge.seg_r.slot_valid == '0);
        if (rst_n) assert (u_core.u_merge.seg_r.run_length == '0);
        if (rst_n) assert (u_core.u_merge.seg_r.run_bins == '0);
      end
      if (u_core.u_merge.seg_r.kind == SEG_END) begin
        if (rst_n) assert (stopped_r);
        ends = ends + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (place == 8'(issued_r) + 8'(stopped_r));
      assert (marks_r <= commits_r);
      assert (commits_r + 4'(u_core.u_emit.bits_valid_r) + waiting == issued_mbs_r);
      assert (!stopped_r || ((stop_mb_r < issued_mbs_r) && (stop_mb_r + 1'b1 == issued_mbs_r)
          && (mb_end_r[stop_mb_r] == issued_r)));
      assert (32'(issued_r) <= BINS && 32'(issued_mbs_r) <= BINS);
      assert (32'(u_core.u_merge.bins_r) <= BINS);
      assert (issued_mbs_r <= 4'(issued_r));
      for (int index = 0; index < BINS; index++) begin
        if (index < 32'(issued_mbs_r)) begin
          assert ((mb_end_r[index] != '0) && (mb_end_r[index] <= issued_r));
          if (index > 0) begin
            assert (mb_end_r[index-1] < mb_end_r[index]);
          end
          if (index < 32'(marks_r)) begin
            assert (mb_end_r[index] <= desc_bits_r);
          end else if (!stopped_r || (index != 32'(stop_mb_r))) begin
            assert (mb_end_r[index] > desc_bits_r);
          end
        end
      end
      assert (!closed_r || (stopped_r && (marks_r == issued_mbs_r)));
      assert (marks_r <= issued_mbs_r);
      assert (opened_r || ((desc_bits_r == '0) && (marks_r == '0) && !closed_r));
      assert (!stopped_r || closed_r || (marks_r <= stop_mb_r));
      assert (starts == 2'(u_core.u_merge.phase_r != 2'd0));
      assert (ends == 2'(u_core.u_merge.phase_r == 2'd3));
      assert (u_core.u_merge.bins_r == issued_r
          + ((u_core.u_merge.seg_valid_r && (u_core.u_merge.seg_r.kind == SEG_BINS))
             ? 5'(u_core.u_merge.seg_r.bin_total) : 5'd0));
      assert ((u_core.u_merge.phase_r >= 2'd2) == (stopped_r || (u_core.u_merge.seg_valid_r
          && (u_core.u_merge.seg_r.kind == SEG_BINS) && u_core.u_merge.seg_r.stop)));
      assert (32'(u_core.u_desc_fifo.count_r) + 32'(u_core.u_merge.seg_valid_r) + 32'($countones(
          u_core.u_low.valid_r
      )) + 32'(u_core.u_emit.desc_valid_r) <= 4);
      assert (32'(u_core.u_desc_fifo.wr_ptr_r)
          == (32'(u_core.u_desc_fifo.rd_ptr_r) + 32'(u_core.u_desc_fifo.count_r)) % 4);

      // the first half has nothing to do
      assert (!u_core.reg_holding && (u_core.reg_fifo_count == '0) && (u_core.byp_fifo_count == '0)
          && (u_core.coded_count == '0)
          && (u_core.u_hpc.fill_r == '0) && !u_core.u_hpc.out_valid_r && !u_core.u_hpc.init_r);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
`ifndef JOIN_PROGRESS
      // the slice start first, then the bits in order, each mark after the last bit of its
      // macroblock and its verdict, and the slice end with the bin count
      if (desc_take) begin
        assert ((desc.kind == DESC_START) == !opened_r);
        assert (!closed_r);
        assert (desc.kind inside {DESC_START, DESC_BITS, DESC_END});
        assert (!desc.lead_valid && !desc.align);
      end
      if (desc_take && (desc.kind == DESC_BITS)) begin
        assert (32'(desc.run_length) == 0);
        if ((5'(position_r) >= desc_bits_r) && (5'(position_r) < desc_after)) begin
          assert (desc.tail[TAIL_W-1-32'(5'(position_r)-desc_bits_r)] == followed_r);
        end
      end
      // a mark is taken in the cycle of its verdict at the earliest
      if (desc_take && desc.mark) begin
        assert (32'(marks_r) < 32'(commits_r) + 32'(verdict_valid));
        if (desc.kind == DESC_END) begin
          assert (stopped_r && (marks_r == stop_mb_r));
          assert (desc_bits_r == issued_r + 5'd1);
          assert (desc.mark_bins[4:0] == issued_r);
          assert (desc.run_length[4:0] == issued_r);
          assert (marks_r + 1'b1 == issued_mbs_r);
        end else begin
          assert (marks_r < issued_mbs_r);
          assert (desc_after == mb_end_r[marks_r]);
          assert (desc.mark_bins[4:0] == mb_end_r[marks_r]);
        end
      end
      assert (!verdict_valid || !verdict_pcm);

      // descriptor credit
      assert (!u_core.desc_push || u_core.desc_ready);
`endif

`ifndef JOIN_SAFETY
      if (32'(cycle_r) >= DEADLINE) begin
        assert (closed_r && (commits_r == issued_mbs_r));
      end
`endif
    end
    cover (rst_n && closed_r && (32'(issued_r) == BINS));
  end

endmodule
