// Front of the join: alr_cabac from its two channels to the inputs of the merge, with stand-ins
// for stages 1 and 2 and the merge. The merge must be offered the regular bins and slice tokens
// of the slice in order, with their tags, and the bypass bins in order.

// The rank argument is proved in three tasks: the counts, then the move in every cycle without a
// stall taking the counts as proved, then the rank taking both as proved.
`ifdef JOIN_RANK_COUNT
`define rank_count assert
`else
`define rank_count assume
`endif
`ifdef JOIN_RANK_MOVE
`define rank_move assert
`else
`define rank_move assume
`endif

module fv_cabac_join_front
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
#(
    parameter int unsigned BINS     = 12,
    parameter int unsigned STALLS   = 4,
    parameter int unsigned DEADLINE = 40
) (
    input logic i_clk,

    // slice, taken in the first cycle
    input logic [BINS-1:0][1:0] i_kind,
    input logic [BINS-1:0]      i_bin,
    input logic [BINS-1:0]      i_mb_end,
    input logic [     3:0]      i_length,

    // group sizes of each channel, free in every cycle
    input logic [REG_LANE_CNT_W-1:0] i_group,
    input logic [BYP_LANE_CNT_W-1:0] i_byp_group
);

  localparam logic [1:0] BIN_REGULAR = 2'd0;
  localparam logic [1:0] BIN_BYPASS = 2'd1;
  localparam logic [1:0] BIN_TERMINATE = 2'd2;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned REG_DEPTH = 2;

  logic first_r = 1'b1;
  logic started_r;
  logic rst_n;

  assign rst_n = !first_r;

  // regular channel entries between the slice tokens, and the bypass stream
  reg_entry_t [  SLOTS-1:0] slice_entries;
  logic       [INDEX_W-1:0] slice_entry_total;
  logic       [  SLOTS-1:0] slice_bypass;
  logic       [INDEX_W-1:0] slice_bypass_total;

  always_comb begin
    slice_entries         = '0;
    slice_bypass          = '0;
    slice_entries[0].kind = REG_SLICE_START;
    slice_entry_total     = INDEX_W'(1);
    slice_bypass_total    = '0;
    for (int index = 0; index < BINS; index++) begin
      if (index < 32'(i_length)) begin
        if (i_kind[index] == BIN_BYPASS) begin
          slice_bypass[slice_bypass_total] = i_bin[index];
          slice_bypass_total = slice_bypass_total + 1'b1;
          slice_entries[slice_entry_total-1'b1].bypass_count =
              slice_entries[slice_entry_total-1'b1].bypass_count + 1'b1;
        end else begin
          slice_entries[slice_entry_total].kind =
              (i_kind[index] == BIN_TERMINATE) ? REG_TERMINATE : REG_BIN;
          slice_entries[slice_entry_total].bin = i_bin[index];
          slice_entries[slice_entry_total].mb_end = i_mb_end[index];
          slice_entry_total = slice_entry_total + 1'b1;
        end
      end
    end
    slice_entries[slice_entry_total].kind = REG_SLICE_END;
    slice_entry_total                     = slice_entry_total + 1'b1;
  end

  // held from the first cycle on, so that the slice is formed once
  reg_entry_t [  SLOTS-1:0] entries;
  logic       [INDEX_W-1:0] entry_total;
  logic       [  SLOTS-1:0] bypass;
  logic       [INDEX_W-1:0] bypass_total;
  logic       [        3:0] length_r;

  always_ff @(posedge i_clk) begin
    first_r   <= 1'b0;
    started_r <= !first_r;
    if (first_r) begin
      entries      <= slice_entries;
      entry_total  <= slice_entry_total;
      bypass       <= slice_bypass;
      bypass_total <= slice_bypass_total;
      length_r     <= i_length;
    end
  end

  // coder
  logic                            reg_valid;
  logic                            reg_ready;
  logic       [REG_LANE_CNT_W-1:0] reg_count;
  reg_entry_t [     REG_LANES-1:0] reg_entries;
  logic                            byp_valid;
  logic                            byp_ready;
  logic       [BYP_LANE_CNT_W-1:0] byp_count;
  logic       [     BYP_LANES-1:0] byp_bins;
  logic                            out_valid;
  out_item_t                       out_item;
  logic                            bits_valid;
  mb_bits_t                        bits;
  logic                            verdict_valid;
  logic                            verdict_pcm;
  logic                            idle;
  logic                            busy;
  logic                            run_long;

  fv_cabac_feed #(
      .SLOTS  (SLOTS),
      .INDEX_W(INDEX_W)
  ) u_feed (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_start       (started_r),
      .i_entries     (entries),
      .i_entry_total (entry_total),
      .i_bypass      (bypass),
      .i_bypass_total(bypass_total),
      .i_group       (i_group),
      .i_byp_group   (i_byp_group),
      .o_reg_valid   (reg_valid),
      .i_reg_ready   (reg_ready),
      .o_reg_count   (reg_count),
      .o_reg_entries (reg_entries),
      .o_byp_valid   (byp_valid),
      .i_byp_ready   (byp_ready),
      .o_byp_count   (byp_count),
      .o_byp_bins    (byp_bins)
  );

  alr_cabac #(
      .CONTEXTS       (8),
      .REG_FIFO_DEPTH (REG_DEPTH),
      .BYP_FIFO_DEPTH (2),
      .DESC_FIFO_DEPTH(4),
      .HOLD_WORDS     (4)
  ) u_core (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .o_idle         (idle),
      .o_busy         (busy),
      .i_reg_valid    (reg_valid),
      .o_reg_ready    (reg_ready),
      .i_reg_count    (reg_count),
      .i_reg_entries  (reg_entries),
      .i_byp_valid    (byp_valid),
      .o_byp_ready    (byp_ready),
      .i_byp_count    (byp_count),
      .i_byp_bins     (byp_bins),
      .o_out_valid    (out_valid),
      .i_out_ready    (1'b1),
      .o_out_item     (out_item),
      .o_bits_valid   (bits_valid),
      .o_bits         (bits),
      .o_verdict_valid(verdict_valid),
      .o_verdict_pcm  (verdict_pcm),
      .o_run_long     (run_long)
  );

  // what the merge takes
  logic                        coded_take;
  coded_t                      coded;
  logic                        byp_take;
  logic   [BYP_LANE_CNT_W-1:0] byp_taken_count;
  logic   [     BYP_LANES-1:0] byp_taken_bins;
  logic   [       INDEX_W-1:0] entry_r;
  logic   [       INDEX_W-1:0] bypass_r;
  logic                        closed_r;
  logic                        stall;
  logic   [               7:0] stalls_r;
  logic   [               7:0] cycle_r;

  assign coded_take      = u_core.coded_valid && u_core.coded_pop;
  assign coded           = u_core.coded_head;
  assign byp_take        = u_core.byp_head_valid && u_core.byp_pop;
  assign byp_taken_count = u_core.byp_head_count;
  assign byp_taken_bins  = u_core.byp_head_bins;
  assign stall           = u_core.u_hpc.stall || u_core.u_merge.stall;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      entry_r  <= '0;
      bypass_r <= '0;
      closed_r <= 1'b0;
      stalls_r <= '0;
      cycle_r  <= '0;
    end else begin
      if (coded_take) begin
        entry_r  <= entry_r + ((coded.kind == SEG_BINS) ? INDEX_W'(coded.count) : INDEX_W'(1));
        closed_r <= closed_r || (coded.kind == SEG_END);
      end
      if (byp_take) begin
        bypass_r <= bypass_r + INDEX_W'(byp_taken_count);
      end
      stalls_r <= stalls_r + 8'(stall);
      if (cycle_r != '1) begin
        cycle_r <= cycle_r + 1'b1;
      end
    end
  end

  // a slice of one to BINS bins that starts with a regular bin and ends with the terminate bin
  // of value 1 that closes its last macroblock
  always_comb begin
    if (first_r) begin
      assume (i_length != '0 && 32'(i_length) <= BINS);
      for (int index = 0; index < BINS; index++) begin
        assume (i_kind[index] inside {BIN_REGULAR, BIN_BYPASS, BIN_TERMINATE});
        if (index == 0) begin
          assume (i_kind[index] != BIN_BYPASS);
        end
        if (index + 1 == 32'(i_length)) begin
          assume (i_kind[index] == BIN_TERMINATE && i_bin[index] && i_mb_end[index]);
        end else if (index + 1 < 32'(i_length)) begin
          assume (i_kind[index] != BIN_TERMINATE || !i_bin[index]);
        end
      end
    end
    if (!first_r) begin
      assume (i_group != '0 && 32'(i_group) <= REG_LANES);
      assume (i_byp_group != '0 && 32'(i_byp_group) <= BYP_LANES);
    end
    assume (32'(stalls_r) + 32'(stall) <= STALLS);
  end


`ifndef JOIN_PROGRESS
  // Invariants for the induction. Every regular entry between the feed and the merge is the
  // entry of the slice at its place, oldest first: the coded FIFO, the result register and the
  // queue of the stage 1 and 2 stand-in, the front's head group and the groups of the regular
  // FIFO behind it. The bypass FIFO holds the next bypass bins.
  logic [7:0] place;
  logic [7:0] taken_place;
  logic [7:0] byp_place;
  logic [1:0] starts;

  function automatic logic same_bin(reg_entry_t entry, hpc_kind_e kind, logic bin, hpc_tag_t tag);
    return (entry.kind == ((kind == KIND_TERMINATE) ? REG_TERMINATE : REG_BIN))
        && (entry.bin == bin) && (entry.bypass_count == tag.bypass_count)
        && (entry.mb_end == tag.mb_end);
  endfunction

  always_comb begin
    coded_t                          held;
    logic       [REG_LANE_CNT_W-1:0] group_count;
    reg_entry_t [     REG_LANES-1:0] group;
    logic       [BYP_LANE_CNT_W-1:0] byp_count_held;
    logic       [     BYP_LANES-1:0] byp_bins_held;
    place       = 8'(entry_r);
    taken_place = '0;
    byp_place   = 8'(bypass_r);

    // coded FIFO, less the copy of a result the merge has taken
    if (rst_n) assert (!u_core.head_taken_r || (u_core.u_coded_fifo.count_r == 1));
    for (int slot = 0; slot < 2; slot++) begin
      if ((slot < 32'(u_core.u_coded_fifo.count_r)) && ((slot != 0) || !u_core.head_taken_r)) begin
        held = u_core.u_coded_fifo.mem_r[(32'(u_core.u_coded_fifo.rd_ptr_r)+slot)%2];
        if (held.kind == SEG_BINS) begin
          if (rst_n) assert ((held.count != '0) && (32'(held.count) <= REG_LANES));
          for (int lane = 0; lane < REG_LANES; lane++) begin
            if (lane < 32'(held.count)) begin
              if (rst_n)
                assert (same_bin(
                    entries[4'(place+8'(lane))],
                    held.results[lane].kind,
                    held.results[lane].bin,
                    held.results[lane].tag
                ));
            end
          end
          place = place + 8'(held.count);
        end else begin
          if (rst_n) assert (held.kind inside {SEG_START, SEG_END});
          if (rst_n)
            assert (entries[4'(place)].kind
                             == ((held.kind == SEG_START) ? REG_SLICE_START : REG_SLICE_END));
          place = place + 8'd1;
        end
      end
    end

    // results and queue of the stand-in
    if (u_core.u_hpc.out_valid_r) begin
      if (rst_n)
        assert ((u_core.u_hpc.out_count_r != '0) && (32'(u_core.u_hpc.out_count_r) <= REG_LANES));
      for (int lane = 0; lane < REG_LANES; lane++) begin
        if (lane < 32'(u_core.u_hpc.out_count_r)) begin
          if (rst_n)
            assert (same_bin(
                entries[4'(place+8'(lane))],
                u_core.u_hpc.results_r[lane].kind,
                u_core.u_hpc.results_r[lane].bin,
                u_core.u_hpc.results_r[lane].tag
            ));
        end
      end
      place = place + 8'(u_core.u_hpc.out_count_r);
    end
    if (rst_n) assert (32'(u_core.u_hpc.fill_r) <= 8);
    for (int slot = 0; slot < 8; slot++) begin
      if (slot < 32'(u_core.u_hpc.fill_r)) begin
        if (rst_n)
          assert (same_bin(
              entries[4'(place)],
              u_core.u_hpc.queue_r[slot].kind,
              u_core.u_hpc.queue_r[slot].bin,
              u_core.u_hpc.queue_r[slot].tag
          ));
        place = place + 8'd1;
      end
    end
    taken_place = place;
    if (rst_n) assert (u_core.u_hpc.ended_r == (place + 8'd2 > 8'(entry_total)));
    if (rst_n)
      assert (!u_core.u_hpc.init_r || ((place == 8'd1) && (u_core.u_hpc.fill_r == '0)
                                                && !u_core.u_hpc.out_valid_r));

    // head group of the front, then the groups of the regular FIFO
    if (u_core.u_front.head_valid_r) begin
      if (rst_n)
        assert ((u_core.u_front.head_count_r != '0)
                && (32'(u_core.u_front.head_count_r) <= REG_LANES));
      for (int lane = 0; lane < REG_LANES; lane++) begin
        if (lane < 32'(u_core.u_front.head_count_r)) begin
          if (rst_n) assert (u_core.u_front.head_r[lane] == entries[4'(place+8'(lane))]);
        end
      end
      place = place + 8'(u_core.u_front.head_count_r);
    end
    for (int slot = 0; slot < REG_DEPTH - 1; slot++) begin
      if (slot < 32'(u_core.u_reg_fifo.count_r)) begin
        {group_count, group} =
            u_core.u_reg_fifo.mem_r[(32'(u_core.u_reg_fifo.rd_ptr_r)+slot)%(REG_DEPTH-1)];
        if (rst_n) assert ((group_count != '0) && (32'(group_count) <= REG_LANES));
        for (int lane = 0; lane < REG_LANES; lane++) begin
          if (lane < 32'(group_count)) begin
            if (rst_n) assert (group[lane] == entries[4'(place+8'(lane))]);
          end
        end
        place = place + 8'(group_count);
      end
    end
    if (rst_n) assert ((u_core.u_reg_fifo.count_r == '0) || u_core.u_front.head_valid_r);

    // bypass FIFO
    for (int slot = 0; slot < 2; slot++) begin
      if (slot < 32'(u_core.u_byp_fifo.count_r)) begin
        {byp_count_held, byp_bins_held} =
            u_core.u_byp_fifo.mem_r[(32'(u_core.u_byp_fifo.rd_ptr_r)+slot)%2];
        if (rst_n) assert ((byp_count_held != '0) && (32'(byp_count_held) <= BYP_LANES));
        for (int lane = 0; lane < BYP_LANES; lane++) begin
          if (lane < 32'(byp_count_held)) begin
            if (rst_n) assert (byp_bins_held[lane] == bypass[4'(byp_place+8'(lane))]);
          end
        end
        byp_place = byp_place + 8'(byp_count_held);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (place == 8'(u_feed.sent_r));
      assert (byp_place == 8'(u_feed.byp_sent_r));
      assert (8'(u_feed.sent_r) <= 8'(entry_total));
      assert (8'(u_feed.byp_sent_r) <= 8'(bypass_total));
      assert (!u_feed.holding_r || ((u_feed.held_r != '0) && (32'(u_feed.held_r) <= REG_LANES)
          && (8'(u_feed.held_r) <= 8'(entry_total) - 8'(u_feed.sent_r))));
      assert (!u_feed.byp_holding_r || ((u_feed.byp_held_r != '0)
          && (32'(u_feed.byp_held_r) <= BYP_LANES)
          && (8'(u_feed.byp_held_r) <= 8'(bypass_total) - 8'(u_feed.byp_sent_r))));
      assert (32'(u_core.u_reg_fifo.count_r) <= REG_DEPTH - 1
          && 32'(u_core.u_byp_fifo.count_r) <= 2 && 32'(u_core.u_coded_fifo.count_r) <= 2);
      assert (32'(u_core.u_reg_fifo.rd_ptr_r) < REG_DEPTH - 1);
      assert (32'(u_core.u_reg_fifo.wr_ptr_r) == (32'(u_core.u_reg_fifo.rd_ptr_r)
          + 32'(u_core.u_reg_fifo.count_r)) % (REG_DEPTH - 1));
      assert (32'(u_core.u_byp_fifo.wr_ptr_r) == (32'(u_core.u_byp_fifo.rd_ptr_r)
          + 32'(u_core.u_byp_fifo.count_r)) % 2);
      assert (32'(u_core.u_coded_fifo.wr_ptr_r) == (32'(u_core.u_coded_fifo.rd_ptr_r)
          + 32'(u_core.u_coded_fifo.count_r)) % 2);
      assert (closed_r == (8'(entry_r) == 8'(entry_total)));
      assert (!u_core.recover_r && !u_core.pcm_open_r && !u_core.pcm_commit_r);
      assert (started_r || ((u_feed.sent_r == '0) && (u_feed.byp_sent_r == '0)
          && !u_feed.holding_r && !u_feed.byp_holding_r));
    end
  end

  // the slice as it was formed in the first cycle
  always_comb begin
    logic [7:0] owed;
    owed = '0;
    if (rst_n) begin
      assert ((32'(entry_total) >= 3) && (32'(entry_total) - 2 + 32'(bypass_total) <= BINS));
      assert (32'(length_r) == 32'(entry_total) - 2 + 32'(bypass_total));
      for (int index = 0; index < SLOTS; index++) begin
        assert ((entries[index].ctx == '0) && (entries[index].slice == '0)
                && (entries[index].pcm == '0) && !entries[index].waited);
        if (index == 0) begin
          assert ((entries[index].kind == REG_SLICE_START) && (entries[index].bypass_count == '0)
                  && !entries[index].bin && !entries[index].mb_end);
        end else if (index + 1 < 32'(entry_total)) begin
          assert (entries[index].kind inside {REG_BIN, REG_TERMINATE});
          if (index + 2 == 32'(entry_total)) begin
            assert ((entries[index].kind == REG_TERMINATE) && entries[index].bin
                    && entries[index].mb_end && (entries[index].bypass_count == '0));
          end else begin
            assert ((entries[index].kind != REG_TERMINATE) || !entries[index].bin);
          end
          owed = owed + 8'(entries[index].bypass_count);
        end else if (index + 1 == 32'(entry_total)) begin
          assert ((entries[index].kind == REG_SLICE_END) && (entries[index].bypass_count == '0)
                  && !entries[index].bin && !entries[index].mb_end);
        end
      end
      assert (owed == 8'(bypass_total));
    end
  end

`endif


`ifdef JOIN_RANK
  // Progress by induction over counts alone. Every entry and bypass bin counts the stage it has
  // reached, and every cycle without a stall moves one on or ends the initialization, so the
  // rank rises by at least 1 until the slice is through. The rank is at most 86 for 12 bins,
  // which bounds the cycles. Kinds, values and order are left to the safety task.
  //
  // The harness counts the entries that have passed each edge between stages, a token passing
  // the edges of the stages it skips. The rank is the sum of these counts, so that it takes no
  // multiplication and its rise follows from the moves of one cycle by addition alone. Separate
  // invariants tie the difference of two neighboring counts to the stage between them.
  logic [7:0] feed_move;
  logic [7:0] load_move;
  logic [7:0] token_move;
  logic [7:0] accept_move;
  logic [7:0] queue_move;
  logic [7:0] result_move;
  logic [7:0] take_move;
  logic [7:0] byp_in_move;
  logic [7:0] byp_out_move;
  logic [7:0] fed_r;
  logic [7:0] loaded_r;
  logic [7:0] accepted_r;
  logic [7:0] queued_r;
  logic [7:0] resulted_r;
  logic [7:0] byp_fed_r;
  logic [7:0] reg_content;
  logic [7:0] coded_content;
  logic [7:0] byp_content;
  logic [7:0] rank;
  logic [7:0] rank_r;
  logic       moved;
  logic       live_r;
  logic       done;

  assign done = (entry_r == entry_total) && (bypass_r == bypass_total);

  // moves of this cycle
  assign feed_move = (reg_valid && reg_ready) ? 8'(reg_count) : '0;
  assign load_move = u_core.u_front.load ? 8'(u_core.u_front.run) : '0;
  assign token_move = u_core.u_front.take_token ? 8'd1 : '0;
  assign accept_move = u_core.u_hpc.accept ? 8'(u_core.u_hpc.i_count) : '0;
  assign queue_move = u_core.u_hpc.move ? 8'(u_core.u_hpc.taken) : '0;
  assign result_move = (u_core.result_valid && u_core.coded_ready) ? 8'(u_core.result_count) : '0;
  assign take_move = !coded_take ? '0 : ((coded.kind == SEG_BINS) ? 8'(coded.count) : 8'd1);
  assign byp_in_move = (byp_valid && byp_ready) ? 8'(byp_count) : '0;
  assign byp_out_move = byp_take ? 8'(byp_taken_count) : '0;
  assign moved = (feed_move != '0) || (load_move != '0) || (token_move != '0)
      || (accept_move != '0) || (queue_move != '0) || (result_move != '0) || (take_move != '0)
      || (byp_in_move != '0) || (byp_out_move != '0) || !started_r
      || (u_core.u_hpc.init_r && !u_core.u_hpc.init_hold);

  // entries past each edge, entry_r and bypass_r being the last
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fed_r      <= '0;
      loaded_r   <= '0;
      accepted_r <= '0;
      queued_r   <= '0;
      resulted_r <= '0;
      byp_fed_r  <= '0;
    end else begin
      fed_r      <= fed_r + feed_move;
      loaded_r   <= loaded_r + load_move + token_move;
      accepted_r <= accepted_r + accept_move + token_move;
      queued_r   <= queued_r + queue_move + token_move;
      resulted_r <= resulted_r + result_move + token_move;
      byp_fed_r  <= byp_fed_r + byp_in_move;
    end
  end

  assign rank = fed_r + loaded_r + accepted_r + queued_r + resulted_r + 8'(entry_r) + byp_fed_r
      + 8'(bypass_r) + 8'(!u_core.u_hpc.init_r) + 8'(started_r);

  // what the FIFOs hold
  always_comb begin
    coded_t                          held;
    logic       [               7:0] size;
    logic       [REG_LANE_CNT_W-1:0] group_count;
    reg_entry_t [     REG_LANES-1:0] group;
    logic       [BYP_LANE_CNT_W-1:0] byp_count_held;
    logic       [     BYP_LANES-1:0] byp_bins_held;
    reg_content   = '0;
    coded_content = '0;
    byp_content   = '0;
    if (u_core.u_front.head_valid_r) begin
      reg_content = 8'(u_core.u_front.head_count_r);
      if (rst_n)
        `rank_count(
            (u_core.u_front.head_count_r != '0) && (32'(u_core.u_front.head_count_r) <= REG_LANES));
    end
    for (int slot = 0; slot < REG_DEPTH - 1; slot++) begin
      if (slot < 32'(u_core.u_reg_fifo.count_r)) begin
        {group_count, group} =
            u_core.u_reg_fifo.mem_r[(32'(u_core.u_reg_fifo.rd_ptr_r)+slot)%(REG_DEPTH-1)];
        reg_content = reg_content + 8'(group_count);
        if (rst_n) `rank_count((group_count != '0) && (32'(group_count) <= REG_LANES));
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      if ((slot < 32'(u_core.u_coded_fifo.count_r)) && ((slot != 0) || !u_core.head_taken_r)) begin
        held          = u_core.u_coded_fifo.mem_r[(32'(u_core.u_coded_fifo.rd_ptr_r)+slot)%2];
        size          = (held.kind == SEG_BINS) ? 8'(held.count) : 8'd1;
        coded_content = coded_content + size;
        if (rst_n) `rank_count((size != '0) && (size <= 8'(REG_LANES)));
      end
      if (slot < 32'(u_core.u_byp_fifo.count_r)) begin
        {byp_count_held, byp_bins_held} =
            u_core.u_byp_fifo.mem_r[(32'(u_core.u_byp_fifo.rd_ptr_r)+slot)%2];
        byp_content = byp_content + 8'(byp_count_held);
        if (rst_n) `rank_count((byp_count_held != '0) && (32'(byp_count_held) <= BYP_LANES));
      end
    end
  end

  // the counts that the rank rests on
  always_comb begin
    if (rst_n) begin
      `rank_count(fed_r == 8'(u_feed.sent_r));
      `rank_count(byp_fed_r == 8'(u_feed.byp_sent_r));
      `rank_count(
          (loaded_r <= fed_r) && (accepted_r <= loaded_r) && (queued_r <= accepted_r)
                  && (resulted_r <= queued_r) && (8'(entry_r) <= resulted_r)
                  && (8'(bypass_r) <= byp_fed_r));
      `rank_count(fed_r - loaded_r == reg_content);
      `rank_count(loaded_r == accepted_r);
      `rank_count(accepted_r - queued_r == 8'(u_core.u_hpc.fill_r));
      `rank_count(
          queued_r - resulted_r == (u_core.u_hpc.out_valid_r ? 8'(u_core.u_hpc.out_count_r) : '0));
      `rank_count(resulted_r - 8'(entry_r) == coded_content);
      `rank_count(byp_fed_r - 8'(bypass_r) == byp_content);
      `rank_count(
          !u_core.u_hpc.out_valid_r || ((u_core.u_hpc.out_count_r != '0)
          && (32'(u_core.u_hpc.out_count_r) <= REG_LANES)));
      `rank_count(32'(u_core.u_hpc.fill_r) <= 8);
      `rank_count(8'(u_feed.sent_r) <= 8'(entry_total));
      `rank_count(8'(u_feed.byp_sent_r) <= 8'(bypass_total));
      `rank_count((32'(entry_total) >= 3) && (32'(entry_total) - 2 + 32'(bypass_total) <= BINS));
      `rank_count(
          !u_feed.holding_r || ((u_feed.held_r != '0) && (32'(u_feed.held_r) <= REG_LANES)
          && (8'(u_feed.held_r) <= 8'(entry_total) - 8'(u_feed.sent_r))));
      `rank_count(
          !u_feed.byp_holding_r || ((u_feed.byp_held_r != '0)
          && (32'(u_feed.byp_held_r) <= BYP_LANES)
          && (8'(u_feed.byp_held_r) <= 8'(bypass_total) - 8'(u_feed.byp_sent_r))));
      `rank_count(
          started_r || ((u_feed.sent_r == '0) && (u_feed.byp_sent_r == '0)
          && !u_feed.holding_r && !u_feed.byp_holding_r));
      `rank_count(
          32'(u_core.u_reg_fifo.count_r) <= REG_DEPTH - 1 && 32'(u_core.u_byp_fifo.count_r) <= 2
          && 32'(u_core.u_coded_fifo.count_r) <= 2);
      `rank_count(32'(u_core.u_reg_fifo.rd_ptr_r) < REG_DEPTH - 1);
      `rank_count(
          32'(u_core.u_reg_fifo.wr_ptr_r) == (32'(u_core.u_reg_fifo.rd_ptr_r)
          + 32'(u_core.u_reg_fifo.count_r)) % (REG_DEPTH - 1));
      `rank_count(
          32'(u_core.u_byp_fifo.wr_ptr_r) == (32'(u_core.u_byp_fifo.rd_ptr_r)
          + 32'(u_core.u_byp_fifo.count_r)) % 2);
      `rank_count(
          32'(u_core.u_coded_fifo.wr_ptr_r) == (32'(u_core.u_coded_fifo.rd_ptr_r)
          + 32'(u_core.u_coded_fifo.count_r)) % 2);
      `rank_count((u_core.u_reg_fifo.count_r == '0) || u_core.u_front.head_valid_r);
      `rank_count(!u_core.head_taken_r || (u_core.u_coded_fifo.count_r == 1));
      `rank_count(!u_core.recover_r && !u_core.pcm_open_r && !u_core.pcm_commit_r);
    end
  end

`ifndef JOIN_RANK_COUNT
  // something moves in every cycle without a stall until the slice is through
  always_comb begin
    if (rst_n && !done && !stall) begin
      `rank_move(moved);
    end
    if (rst_n && u_core.u_hpc.start) begin
      `rank_move(token_move != '0);
    end
  end

`ifndef JOIN_RANK_MOVE
  always_ff @(posedge i_clk) begin
    rank_r <= rank;
    live_r <= rst_n && !done && !stall;
  end

  always_comb begin
    if (rst_n) begin
      if (live_r) begin
        assert (rank > rank_r);
      end
      assert (rank <= 8'd6 * 8'(entry_total) + 8'd2 * 8'(bypass_total) + 8'd2);
      assert (done || (32'(rank) + 32'(stalls_r) + 2 >= 32'(cycle_r)));
      if (32'(cycle_r) >= 6 * 14 + 2 + STALLS + 3) begin
        assert (done);
      end
    end
  end
`endif
`endif
`endif

  always_comb begin
    if (rst_n) begin
`ifndef JOIN_PROGRESS
      // regular bins and tokens in slice order, with their kinds, values and tags
      if (coded_take) begin
        assert (!closed_r);
        if (coded.kind == SEG_BINS) begin
          assert (coded.count != '0 && 32'(coded.count) <= REG_LANES);
          for (int lane = 0; lane < REG_LANES; lane++) begin
            if (lane < 32'(coded.count)) begin
              assert (entries[entry_r+INDEX_W'(lane)].kind
                      == ((coded.results[lane].kind == KIND_TERMINATE) ? REG_TERMINATE : REG_BIN));
              assert (coded.results[lane].bin == entries[entry_r+INDEX_W'(lane)].bin);
              assert (coded.results[lane].tag.bypass_count
                      == entries[entry_r+INDEX_W'(lane)].bypass_count);
              assert (coded.results[lane].tag.mb_end == entries[entry_r+INDEX_W'(lane)].mb_end);
            end
          end
        end else begin
          assert (entries[entry_r].kind
                  == ((coded.kind == SEG_START) ? REG_SLICE_START : REG_SLICE_END));
        end
      end

      // bypass bins in stream order
      if (byp_take) begin
        assert (byp_taken_count != '0 && 32'(byp_taken_count) <= BYP_LANES);
        for (int lane = 0; lane < BYP_LANES; lane++) begin
          if (lane < 32'(byp_taken_count)) begin
            assert (32'(bypass_r) + lane < 32'(bypass_total));
            assert (byp_taken_bins[lane] == bypass[bypass_r+INDEX_W'(lane)]);
          end
        end
      end

`endif

      // everything taken within the deadline, and nothing left in front of the merge
`ifndef JOIN_RANK
      if (closed_r) begin
        assert (entry_r == entry_total);
      end
`endif
`ifndef JOIN_SAFETY
      if (32'(cycle_r) >= DEADLINE) begin
        assert (closed_r && (bypass_r == bypass_total));
        assert (!u_core.reg_holding && (u_core.reg_fifo_count == '0)
                && (u_core.byp_fifo_count == '0) && !u_core.bin_valid && u_core.hpc_idle
                && (u_core.coded_count == '0));
      end
`endif
    end
    cover (rst_n && closed_r && (bypass_r == bypass_total) && (32'(length_r) == BINS));
  end

endmodule

`undef rank_count
`undef rank_move
