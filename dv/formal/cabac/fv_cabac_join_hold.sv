// Output of the join: alr_cabac from the packer to its output, through the item register and
// the hold, with stand-ins for the merge, the low update, the emit stage and the packer. The
// packer stand-in numbers its items, and they must leave in the same order, unchanged, with
// every verdict of the emit stand-in as the hold receives it.
module fv_cabac_join_hold
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
#(
    parameter int unsigned STALLS     = 4,
    parameter int unsigned DEADLINE   = 36,
    parameter int unsigned MB_ITEMS   = 0,
    parameter int unsigned HOLD_WORDS = 4
) (
    input logic i_clk,

    // output stalls, free in every cycle
    input logic i_out_ready
);

  // The rank task takes the facts of the invariants as proved by the task that asserts them
  // on the same build, so that its induction has only the rank to show.
`ifdef HOLD_FACTS_PROVED
  `define HOLD_FACT assume
`else
  `define HOLD_FACT assert
`endif

  localparam int unsigned ITEMS = 32;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned HOLD_ADDR_W = $clog2(HOLD_WORDS);
  localparam int unsigned POINTER_W = HOLD_ADDR_W + 1;

  // entries of the output FIFO in front of its commit pointer
  logic [2:0] fifo_committed;

  assign fifo_committed = 3'(u_core.u_hold.fifo_commit_r - u_core.u_hold.fifo_read_r);

  // stages of the low update stand-in
  localparam int unsigned LOW_STAGES = 2;

  logic first_r = 1'b1;
  logic rst_n;

  assign rst_n = !first_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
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
      .HOLD_WORDS     (HOLD_WORDS)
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
      .i_out_ready    (i_out_ready),
      .o_out_item     (out_item),
      .o_bits_valid   (bits_valid),
      .o_bits         (bits),
      .o_verdict_valid(verdict_valid),
      .o_verdict_pcm  (verdict_pcm),
      .o_run_long     (run_long)
  );

  // items as the packer gives them and as they leave
  logic                         made;
  out_item_t                    item;
  logic                         take;
  logic      [INDEX_W-1:0]      made_r;
  logic      [INDEX_W-1:0]      taken_r;
  out_kind_e [  ITEMS-1:0]      kind_r;
  logic      [  ITEMS-1:0][1:0] count_r;
  logic      [  ITEMS-1:0][4:0] bins_r;
  logic                         ended_r;
  logic                         out_wait_r;
  out_item_t                    out_item_r;
  logic                         same_item;
  logic                         stall;
  logic      [        7:0]      stalls_r;
  logic      [        8:0]      cycle_r;

  assign made = u_core.item_push && u_core.item_ready;
  assign item = u_core.item;
  assign take = out_valid && i_out_ready;
  assign stall = u_core.u_merge.stall || u_core.u_pack.stall || !i_out_ready;
  assign same_item = (out_item.kind == out_item_r.kind) && (out_item.count == out_item_r.count)
      && (out_item.data == out_item_r.data)
      && (out_item.bin_count[4:0] == out_item_r.bin_count[4:0]);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      made_r     <= '0;
      taken_r    <= '0;
      ended_r    <= 1'b0;
      out_wait_r <= 1'b0;
      stalls_r   <= '0;
      cycle_r    <= '0;
    end else begin
      if (made) begin
        made_r          <= made_r + 1'b1;
        kind_r[made_r]  <= item.kind;
        count_r[made_r] <= item.count;
        bins_r[made_r]  <= item.bin_count[4:0];
      end
      if (take) begin
        taken_r <= taken_r + 1'b1;
        ended_r <= ended_r || (out_item.kind == OUT_SLICE_END);
      end
      out_wait_r <= out_valid && !i_out_ready;
      stalls_r   <= stalls_r + 8'(stall);
      if (cycle_r != '1) begin
        cycle_r <= cycle_r + 1'b1;
      end
    end
    out_item_r <= out_item;
  end

  always_comb begin
    assume (32'(stalls_r) + 32'(stall) <= STALLS);
  end

  // A macroblock whose data fills the hold before its verdict stops the coder, because the
  // descriptor credit then holds back the segment that ends it. The design's hold has room for a
  // macroblock up to its bit limit. With MB_ITEMS set, a macroblock is given at most that many
  // data items. Without it the hold must have room for every macroblock of the slice, which the
  // invariants below show for a hold of 16 words.
  localparam int unsigned MB_ROOM = (MB_ITEMS != 0) ? MB_ITEMS : HOLD_WORDS;

  logic [7:0] mb_data_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mb_data_r <= '0;
    end else if (made) begin
      if (item.kind == OUT_DATA) begin
        mb_data_r <= mb_data_r + 1'b1;
      end else if (item.kind != OUT_SLICE_END) begin
        mb_data_r <= '0;
      end
    end
  end

  always_comb begin
    if ((MB_ITEMS != 0) && u_core.item_push && (item.kind == OUT_DATA)) begin
      assume (32'(mb_data_r) < MB_ITEMS);
    end
  end

`ifndef JOIN_PROGRESS
  // Invariants for the induction. Every item between the packer and the output is the packer's
  // item of its place, oldest first: the output FIFO, the word read from the hold RAM, the words
  // in the RAM and the item register. The side FIFO holds the items of the flag words in order.
  // Entries of the output FIFO behind its commit pointer are data, and only while no commit
  // verdict is ahead and the RAM holds no committed word.
  localparam int unsigned WORD_W = 2 + OUT_BYTES * 8;

  logic [INDEX_W-1:0] place;
  logic [        2:0] side;

  function automatic logic same(out_item_t entry, logic [INDEX_W-1:0] index, out_kind_e kind,
                                logic [1:0] count, logic [4:0] through);
    return (entry.kind == kind) && (entry.count == count) && (entry.data[0][4:0] == index)
        && ((kind != OUT_DATA) || (count inside {2'd1, 2'd2}))
        && ((kind == OUT_DATA) || (entry.bin_count[4:0] == through));
  endfunction

  always_comb begin
    out_item_t                   entry;
    logic      [     WORD_W-1:0] word;
    logic      [HOLD_ADDR_W-1:0] address;
    place = taken_r;
    side  = '0;

    for (int slot = 0; slot < 4; slot++) begin
      if (slot < 32'(u_core.u_hold.fifo_count)) begin
        entry = u_core.u_hold.fifo_r[2'(u_core.u_hold.fifo_read_r+3'(slot))];
        if (rst_n)
          `HOLD_FACT((place != made_r) && same(
                     entry, place, kind_r[place], count_r[place], bins_r[place]));
        if (rst_n && (slot >= 32'(fifo_committed))) `HOLD_FACT(kind_r[place] == OUT_DATA);
        place = place + 1'b1;
      end
    end

    for (int slot = 0; slot <= HOLD_WORDS; slot++) begin
      logic present;
      if (slot == 0) begin
        present = u_core.u_hold.read_pending_r;
        word    = u_core.u_hold.read_bank_r ? u_core.u_hold.g_bank[1].u_ram.rdata_r
                                            : u_core.u_hold.g_bank[0].u_ram.rdata_r;
      end else begin
        present = (slot - 1) < 32'(u_core.u_hold.held_r);
        address = HOLD_ADDR_W'(u_core.u_hold.read_addr_r + HOLD_ADDR_W'(slot - 1));
        word    = address[0] ? u_core.u_hold.g_bank[1].u_ram.mem_r[address[HOLD_ADDR_W-1:1]]
                             : u_core.u_hold.g_bank[0].u_ram.mem_r[address[HOLD_ADDR_W-1:1]];
      end
      if (present) begin
        if (rst_n) `HOLD_FACT(place != made_r);
        if (word[WORD_W-1]) begin
          entry = u_core.u_hold.u_side_fifo.mem_r[(32'(u_core.u_hold.u_side_fifo.rd_ptr_r)+32'(side))%4];
          if (rst_n)
            `HOLD_FACT(
                (32'(side) < 32'(u_core.u_hold.u_side_fifo.count_r))
                             && (kind_r[place] != OUT_DATA)
                             && same(
                entry, place, kind_r[place], count_r[place], bins_r[place]));
          side = side + 1'b1;
        end else begin
          if (rst_n)
            `HOLD_FACT(
                (kind_r[place] == OUT_DATA)
                             && (count_r[place] == (word[WORD_W-2] ? 2'd2 : 2'd1))
                             && (word[4:0] == place));
        end
        place = place + 1'b1;
      end
    end

    if (u_core.item_valid_r) begin
      if (rst_n)
        `HOLD_FACT((place != made_r) && same(
                   u_core.item_r, place, kind_r[place], count_r[place], bins_r[place]));
      place = place + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      `HOLD_FACT(place == made_r);
      `HOLD_FACT(!u_core.recover_r && !u_core.pcm_open_r && !u_core.pcm_commit_r);
      // the first half has nothing to do
      `HOLD_FACT(
          !u_core.reg_holding && (u_core.reg_fifo_count == '0) && (u_core.byp_fifo_count == '0)
          && (u_core.coded_count == '0)
          && (u_core.u_hpc.fill_r == '0) && !u_core.u_hpc.out_valid_r && !u_core.u_hpc.init_r);
      `HOLD_FACT(32'(side) == 32'(u_core.u_hold.u_side_fifo.count_r));
      `HOLD_FACT(u_core.u_pack.number_r[4:0] == made_r);
      `HOLD_FACT(32'(u_core.u_hold.held_r) <= HOLD_WORDS);
      `HOLD_FACT(
          32'(POINTER_W'(u_core.u_hold.commit_addr_r - u_core.u_hold.read_addr_r))
          <= 32'(u_core.u_hold.held_r));
      `HOLD_FACT(
          u_core.u_hold.write_addr_r
          == POINTER_W'(u_core.u_hold.read_addr_r + POINTER_W'(u_core.u_hold.held_r)));
      `HOLD_FACT(32'(u_core.u_hold.fifo_count) + 32'(u_core.u_hold.read_pending_r) <= 4);
      `HOLD_FACT(
          !u_core.u_hold.read_pending_r || (u_core.u_hold.read_bank_r
          == 1'(u_core.u_hold.read_addr_r - 1'b1)));
      `HOLD_FACT(32'(fifo_committed) <= 32'(u_core.u_hold.fifo_count));
      if (u_core.u_hold.fifo_open) begin
        `HOLD_FACT(
            (u_core.u_hold.ahead_r == '0) && !u_core.u_hold.read_pending_r
            && (u_core.u_hold.commit_addr_r == u_core.u_hold.read_addr_r));
      end
      `HOLD_FACT(
          32'(u_core.u_hold.u_side_fifo.wr_ptr_r) == (32'(u_core.u_hold.u_side_fifo.rd_ptr_r)
          + 32'(u_core.u_hold.u_side_fifo.count_r)) % 4);
      `HOLD_FACT(32'(u_core.u_hold.fifo_count) <= 4 && 32'(u_core.u_hold.u_side_fifo.count_r) <= 4);
    end
  end
`endif

`ifdef HOLD_RANK
  // Progress by induction. Every token of the slice weighs the moves it still has to make: 20
  // before the merge issues it, 19 in the merge's segment, 18 and 17 in the two low stages,
  // 13 in the emit stage, 12 in the descriptor FIFO (6 for the slice end once its mark is made),
  // 5 for an item in the item register, 4 for an uncommitted word in the hold, 3 for a committed
  // one, 2 for the word being read or an uncommitted entry of the output FIFO and 1 for a
  // committed entry. Every further step the packer may still take on one descriptor weighs 6,
  // since it makes an item of weight 5. Every cycle without a stall lowers the rank until the
  // tokens weigh 0, and the slice start, at most 12 segments, the slice end and 4 further steps
  // give at most 304 at the start.
  localparam int unsigned SLICE_BINS = 12;
  localparam int unsigned TOKEN_WEIGHT = 20;
  localparam int unsigned EXTRA_WEIGHT = 6;
  localparam int unsigned EXTRA_STEPS = 4;
  localparam int unsigned RANK_START = (SLICE_BINS + 2) * TOKEN_WEIGHT + EXTRA_STEPS * EXTRA_WEIGHT;
  localparam logic [1:0] PHASE_START = 2'd0;
  localparam logic [1:0] PHASE_BINS = 2'd1;
  localparam logic [1:0] PHASE_DONE = 2'd3;

  logic  [          9:0] rank;
  logic  [          9:0] rank_r;
  logic  [          9:0] rank_total;
  logic  [          9:0] work_r;
  logic                  live_r;
  logic                  stop_done_r;
  logic                  end_queued_r;
  logic                  stop_emit_r;
  logic  [          3:0] ends;
  logic  [          3:0] stops;
  logic  [          3:0] marks;
  logic  [POINTER_W-1:0] uncommitted;
  logic  [POINTER_W-1:0] committed;
  logic  [          1:0] phase;
  logic                  done;
  logic                  end_left;
  logic                  start_ahead;
  logic                  end_unmarked;
  logic                  open_data;
  logic                  verdict_ahead;
  desc_t                 queued        [4];
  logic  [          2:0] queue_count;

  // descriptor FIFO, oldest first
  assign queue_count = u_core.u_desc_fifo.count_r;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      queued[slot] = u_core.u_desc_fifo.mem_r[(32'(u_core.u_desc_fifo.rd_ptr_r)+slot)%4];
    end
  end

  assign phase       = u_core.u_merge.phase_r;
  assign uncommitted = POINTER_W'(u_core.u_hold.write_addr_r - u_core.u_hold.commit_addr_r);
  assign committed   = POINTER_W'(u_core.u_hold.commit_addr_r - u_core.u_hold.read_addr_r);

  always_comb begin
    desc_t     entry;
    out_item_t held;
    rank  = '0;
    ends  = 4'(ended_r);
    stops = 4'(stop_done_r);
    marks = '0;

    // tokens the merge has still to issue
    if (phase == PHASE_START) begin
      rank = 10'((SLICE_BINS + 2) * TOKEN_WEIGHT);
    end else if (phase == PHASE_BINS) begin
      rank = 10'(TOKEN_WEIGHT) * (10'(SLICE_BINS) - 10'(u_core.u_merge.bins_r) + 10'd1);
    end else if (phase != PHASE_DONE) begin
      rank = 10'(TOKEN_WEIGHT);
    end

    // register stages to the descriptor FIFO
    if (u_core.u_merge.seg_valid_r) begin
      rank  = rank + 10'd19;
      ends  = ends + 4'(u_core.u_merge.seg_r.kind == SEG_END);
      stops = stops + 4'((u_core.u_merge.seg_r.kind == SEG_BINS) && u_core.u_merge.seg_r.stop);
    end
    for (int stage = 0; stage < LOW_STAGES; stage++) begin
      if (u_core.u_low.valid_r[stage]) begin
        rank = rank + 10'(18 - stage);
        ends = ends + 4'(u_core.u_low.info_r[stage].kind == SEG_END);
        stops = stops + 4'((u_core.u_low.info_r[stage].kind == SEG_BINS)
            && u_core.u_low.info_r[stage].stop);
      end
    end
    if (u_core.u_emit.desc_valid_r) begin
      rank  = rank + 10'd13;
      ends  = ends + 4'(u_core.u_emit.desc_r.kind == DESC_END);
      marks = marks + 4'((u_core.u_emit.desc_r.kind == DESC_BITS) && u_core.u_emit.desc_r.mark);
    end

    // descriptor FIFO and packer
    for (int slot = 0; slot < 4; slot++) begin
      if (slot < 32'(u_core.u_desc_fifo.count_r)) begin
        entry = queued[slot];
        rank  = rank + 10'd12;
        ends  = ends + 4'(entry.kind == DESC_END);
        marks = marks + 4'(((entry.kind == DESC_BITS) && entry.mark) || (entry.kind == DESC_END));
        if ((slot == 0) && u_core.u_pack.end_marked_r) begin
          rank  = rank - 10'd6;
          marks = marks - 4'd1;
        end
      end
    end

    // item register and hold
    if (u_core.item_valid_r) begin
      rank  = rank + 10'd5;
      ends  = ends + 4'(u_core.item_r.kind == OUT_SLICE_END);
      marks = marks + 4'(u_core.item_r.kind == OUT_MB_MARK);
    end
    rank = rank + 10'd4 * 10'(uncommitted) + 10'd3 * 10'(committed)
        + 10'd2 * 10'(u_core.u_hold.read_pending_r) + 10'd2 * 10'(u_core.u_hold.fifo_count)
        - 10'(fifo_committed);
    for (int slot = 0; slot < 4; slot++) begin
      if (slot < 32'(u_core.u_hold.u_side_fifo.count_r)) begin
        held = u_core.u_hold.u_side_fifo.mem_r[(32'(u_core.u_hold.u_side_fifo.rd_ptr_r)+slot)%4];
        ends = ends + 4'(held.kind == OUT_SLICE_END);
      end
      if (slot < 32'(u_core.u_hold.fifo_count)) begin
        held = u_core.u_hold.fifo_r[2'(u_core.u_hold.fifo_read_r+3'(slot))];
        ends = ends + 4'(held.kind == OUT_SLICE_END);
      end
    end
  end

  assign done       = rank == '0;

  // steps of the packer beyond one for each descriptor still free to be taken
  assign rank_total = rank + 10'(EXTRA_WEIGHT) * (10'(EXTRA_STEPS) - 10'(u_core.u_pack.extra_r));

  // the slice start has not yet reached the packer
  always_comb begin
    start_ahead = (phase == PHASE_START)
        || (u_core.u_merge.seg_valid_r && (u_core.u_merge.seg_r.kind == SEG_START))
        || (u_core.u_emit.desc_valid_r && (u_core.u_emit.desc_r.kind == DESC_START));
    for (int stage = 0; stage < LOW_STAGES; stage++) begin
      start_ahead |= u_core.u_low.valid_r[stage] && (u_core.u_low.info_r[stage].kind == SEG_START);
    end
    for (int slot = 0; slot < 4; slot++) begin
      start_ahead |= (slot < 32'(u_core.u_desc_fifo.count_r)) && (queued[slot].kind == DESC_START);
    end
  end

  // the slice end has not yet given its mark
  always_comb begin
    end_unmarked = (phase != PHASE_DONE)
        || (u_core.u_merge.seg_valid_r && (u_core.u_merge.seg_r.kind == SEG_END))
        || (u_core.u_emit.desc_valid_r && (u_core.u_emit.desc_r.kind == DESC_END));
    for (int stage = 0; stage < LOW_STAGES; stage++) begin
      end_unmarked |= u_core.u_low.valid_r[stage] && (u_core.u_low.info_r[stage].kind == SEG_END);
    end
    for (int slot = 0; slot < 4; slot++) begin
      end_unmarked |= (slot < 32'(u_core.u_desc_fifo.count_r)) && (queued[slot].kind == DESC_END)
          && !((slot == 0) && u_core.u_pack.end_marked_r);
    end
  end

  // Data of a macroblock whose verdict is not yet given, from the oldest descriptor to the
  // newest, and an end of a macroblock still before the emit stage.
  always_comb begin
    desc_t entry;
    open_data = mb_data_r != '0;
    if (u_core.item_valid_r && (u_core.item_r.kind == OUT_MB_MARK)) begin
      open_data = 1'b0;
    end
    for (int slot = 0; slot < 4; slot++) begin
      entry = queued[slot];
      if (slot < 32'(u_core.u_desc_fifo.count_r)) begin
        if ((entry.kind == DESC_END) || ((entry.kind == DESC_BITS) && entry.mark)) begin
          open_data = 1'b0;
        end else if (entry.kind == DESC_BITS) begin
          open_data = 1'b1;
        end
      end
    end
    if (u_core.u_emit.desc_valid_r) begin
      if ((u_core.u_emit.desc_r.kind == DESC_END) || u_core.u_emit.bits_valid_r) begin
        open_data = 1'b0;
      end else if (u_core.u_emit.desc_r.kind == DESC_BITS) begin
        open_data = 1'b1;
      end
    end
    verdict_ahead = (phase == PHASE_START) || (phase == PHASE_BINS)
        || (u_core.u_merge.seg_valid_r && (u_core.u_merge.seg_r.kind == SEG_BINS)
            && u_core.u_merge.seg_r.mb_end);
    for (int stage = 0; stage < LOW_STAGES; stage++) begin
      verdict_ahead |= u_core.u_low.valid_r[stage]
          && (u_core.u_low.info_r[stage].kind == SEG_BINS) && u_core.u_low.info_r[stage].mb_end;
    end
  end

  // the slice end has left the packer
  always_comb begin
    out_item_t held;
    end_left = ended_r || (u_core.item_valid_r && (u_core.item_r.kind == OUT_SLICE_END));
    for (int slot = 0; slot < 4; slot++) begin
      held = u_core.u_hold.u_side_fifo.mem_r[(32'(u_core.u_hold.u_side_fifo.rd_ptr_r)+slot)%4];
      end_left |= (slot < 32'(u_core.u_hold.u_side_fifo.count_r)) && (held.kind == OUT_SLICE_END);
      held = u_core.u_hold.fifo_r[2'(u_core.u_hold.fifo_read_r+3'(slot))];
      end_left |= (slot < 32'(u_core.u_hold.fifo_count)) && (held.kind == OUT_SLICE_END);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rank_r       <= 10'(RANK_START);
      work_r       <= '0;
      live_r       <= 1'b0;
      stop_done_r  <= 1'b0;
      end_queued_r <= 1'b0;
      stop_emit_r  <= 1'b0;
    end else begin
      rank_r <= rank_total;
      work_r <= work_r + 10'(!stall && !done);
      live_r <= 1'b1;
      stop_emit_r <= u_core.u_low.valid_r[LOW_STAGES-1] && (u_core.u_low.info_r[LOW_STAGES-1].kind == SEG_BINS)
          && u_core.u_low.info_r[LOW_STAGES-1].stop;
      if (u_core.u_low.valid_r[LOW_STAGES-1] && (u_core.u_low.info_r[LOW_STAGES-1].kind == SEG_BINS)
          && u_core.u_low.info_r[LOW_STAGES-1].stop) begin
        stop_done_r <= 1'b1;
      end
      if (u_core.u_emit.desc_valid_r && (u_core.u_emit.desc_r.kind == DESC_END)) begin
        end_queued_r <= 1'b1;
      end
    end
  end

  // the words from the commit address on hold data of the macroblock in progress
  logic words_ok;

  always_comb begin
    logic [     WORD_W-1:0] word;
    logic [HOLD_ADDR_W-1:0] address;
    words_ok = 1'b1;
    for (int slot = 0; slot < HOLD_WORDS; slot++) begin
      address = HOLD_ADDR_W'(u_core.u_hold.read_addr_r + HOLD_ADDR_W'(slot));
      word    = address[0] ? u_core.u_hold.g_bank[1].u_ram.mem_r[address[HOLD_ADDR_W-1:1]]
                           : u_core.u_hold.g_bank[0].u_ram.mem_r[address[HOLD_ADDR_W-1:1]];
      if ((slot < 32'(u_core.u_hold.held_r)) && (slot >= 32'(committed))) begin
        words_ok &= !word[WORD_W-1];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
`ifndef HOLD_FACTS
      // the rank falls in every cycle without a stall until the slice is through
      assert (32'(rank_total) + 32'(work_r) <= RANK_START);
      if (live_r) begin
        assert (rank_total <= rank_r);
      end
      if (!done) begin
        assert (32'(cycle_r) <= 32'(stalls_r) + 32'(work_r));
      end else begin
        assert (ended_r && (taken_r == made_r) && idle);
      end
      if (32'(cycle_r) >= RANK_START + STALLS) begin
        assert (done);
      end
`endif

      // the merge stand-in issues one slice start, one stop and one slice end
      `HOLD_FACT((phase != PHASE_START) || (u_core.u_merge.bins_r == '0));
      `HOLD_FACT((phase != PHASE_BINS) || (32'(u_core.u_merge.bins_r) < SLICE_BINS));
      `HOLD_FACT(32'(u_core.u_merge.bins_r) <= SLICE_BINS);
      `HOLD_FACT(32'(ends) == 32'(phase == PHASE_DONE));
      `HOLD_FACT(32'(stops) == 32'((phase != PHASE_START) && (phase != PHASE_BINS)));
      `HOLD_FACT(!end_queued_r || (stop_done_r && !stop_emit_r && (phase == PHASE_DONE)));
      `HOLD_FACT(!stop_emit_r || (stop_done_r && u_core.u_emit.bits_valid_r));
      `HOLD_FACT(
          end_queued_r == (end_left || (u_core.u_desc_fifo.count_r != '0
          && queued[2'(queue_count - 1'b1)].kind == DESC_END)));
      if (u_core.u_emit.desc_valid_r && (u_core.u_emit.desc_r.kind == DESC_END)) begin
        `HOLD_FACT(stop_done_r && !end_queued_r && !stop_emit_r);
      end
      for (int stage = 0; stage < LOW_STAGES; stage++) begin
        if (u_core.u_low.valid_r[stage] && (u_core.u_low.info_r[stage].kind == SEG_END)) begin
          `HOLD_FACT(stop_done_r || ((u_core.u_low.valid_r >> (stage + 1)) != '0));
        end
      end
      if (u_core.u_merge.seg_valid_r && (u_core.u_merge.seg_r.kind == SEG_END)) begin
        `HOLD_FACT(stop_done_r || (u_core.u_low.valid_r != '0));
      end

      // segments in issue order, the stop the last of the bins
      if (u_core.u_merge.seg_valid_r) begin
        `HOLD_FACT(u_core.u_merge.seg_r.kind != SEG_PCM);
        `HOLD_FACT(!u_core.u_merge.seg_r.stop || u_core.u_merge.seg_r.mb_end);
        if ((u_core.u_merge.seg_r.kind == SEG_BINS) && !u_core.u_merge.seg_r.stop) begin
          `HOLD_FACT(phase == PHASE_BINS);
        end
      end
      for (int stage = 0; stage < LOW_STAGES; stage++) begin
        if (u_core.u_low.valid_r[stage]) begin
          `HOLD_FACT(u_core.u_low.info_r[stage].kind != SEG_PCM);
          `HOLD_FACT(!u_core.u_low.info_r[stage].stop || u_core.u_low.info_r[stage].mb_end);
          if ((u_core.u_low.info_r[stage].kind == SEG_BINS) && !u_core.u_low.info_r[stage].stop)
          begin
            logic later_stop;
            later_stop = u_core.u_merge.seg_valid_r && u_core.u_merge.seg_r.stop
                && (u_core.u_merge.seg_r.kind == SEG_BINS);
            for (int newer = 0; newer < stage; newer++) begin
              later_stop |= u_core.u_low.valid_r[newer] && u_core.u_low.info_r[newer].stop
                  && (u_core.u_low.info_r[newer].kind == SEG_BINS);
            end
            `HOLD_FACT(!stop_done_r && ((phase == PHASE_BINS) || later_stop));
          end
        end
      end
      `HOLD_FACT(!u_core.u_emit.desc_valid_r || (u_core.u_emit.desc_r.kind != 2'd3));
      for (int slot = 0; slot < 4; slot++) begin
        if (slot < 32'(u_core.u_desc_fifo.count_r)) begin
          `HOLD_FACT(queued[slot].kind != 2'd3);
        end
      end
      if (u_core.u_emit.desc_valid_r && (u_core.u_emit.desc_r.kind == DESC_BITS)
          && !stop_emit_r) begin
        `HOLD_FACT(!stop_done_r);
      end

      // items of the slice so far and to come, fewer than the numbers of the harness
      `HOLD_FACT(32'(made_r) + 32'(u_core.u_merge.seg_valid_r) + 32'($countones(u_core.u_low.valid_r
                 )) + 32'(u_core.u_emit.desc_valid_r) + 32'(u_core.u_desc_fifo.count_r) +
                     32'(phase == PHASE_START) + 32'(phase != PHASE_DONE) + 32'(end_unmarked) <=
                     32'(u_core.u_merge.bins_r) + 3 + 32'(u_core.u_pack.extra_r));
      `HOLD_FACT(32'(u_core.u_pack.extra_r) <= EXTRA_STEPS);

      // nothing comes before the slice start
      if (phase == PHASE_START) begin
        `HOLD_FACT(
            !u_core.u_merge.seg_valid_r && (u_core.u_low.valid_r == '0)
            && !u_core.u_emit.desc_valid_r && (u_core.u_desc_fifo.count_r == '0));
      end
      if (u_core.u_merge.seg_valid_r && (u_core.u_merge.seg_r.kind == SEG_START)) begin
        `HOLD_FACT(
            (u_core.u_low.valid_r == '0) && !u_core.u_emit.desc_valid_r
            && (u_core.u_desc_fifo.count_r == '0));
      end
      for (int stage = 0; stage < LOW_STAGES; stage++) begin
        if (u_core.u_low.valid_r[stage] && (u_core.u_low.info_r[stage].kind == SEG_START)) begin
          `HOLD_FACT(
              ((u_core.u_low.valid_r >> (stage + 1)) == '0) && !u_core.u_emit.desc_valid_r
              && (u_core.u_desc_fifo.count_r == '0));
        end
      end
      for (int slot = 1; slot < 4; slot++) begin
        if (slot < 32'(u_core.u_desc_fifo.count_r)) begin
          `HOLD_FACT(queued[slot].kind != DESC_START);
        end
      end
      if (start_ahead) begin
        `HOLD_FACT((u_core.u_desc_fifo.count_r == '0) || (queued[0].kind == DESC_START));
        `HOLD_FACT(
            !u_core.u_emit.desc_valid_r || (u_core.u_emit.desc_r.kind != DESC_START)
            || (u_core.u_desc_fifo.count_r == '0));
      end
      if (start_ahead) begin
        `HOLD_FACT(
            (made_r == '0) && (taken_r == '0) && !u_core.item_valid_r && (mb_data_r == '0)
            && !u_core.u_pack.end_marked_r && !ended_r);
      end

      `HOLD_FACT(taken_r <= made_r);
      if (!start_ahead) begin
        `HOLD_FACT((made_r != '0) && (kind_r[0] == OUT_SLICE_START));
      end
      for (int place = 1; place < ITEMS; place++) begin
        if (place < 32'(made_r)) begin
          `HOLD_FACT(kind_r[place] != OUT_SLICE_START);
        end
      end

      // nothing follows the slice end
      for (int stage = 0; stage < LOW_STAGES; stage++) begin
        if (u_core.u_low.valid_r[stage] && (u_core.u_low.info_r[stage].kind == SEG_END)) begin
          `HOLD_FACT(
              !u_core.u_merge.seg_valid_r && ((u_core.u_low.valid_r & ((3'd1 << stage) - 3'd1))
              == '0));
        end
      end
      if (u_core.u_emit.desc_valid_r && (u_core.u_emit.desc_r.kind == DESC_END)) begin
        `HOLD_FACT(!u_core.u_merge.seg_valid_r && (u_core.u_low.valid_r == '0));
      end
      for (int slot = 0; slot < 4; slot++) begin
        if ((slot < 32'(u_core.u_desc_fifo.count_r)) && (queued[slot].kind == DESC_END)) begin
          `HOLD_FACT(
              (slot + 1 == 32'(u_core.u_desc_fifo.count_r)) && !u_core.u_merge.seg_valid_r
              && (u_core.u_low.valid_r == '0) && !u_core.u_emit.desc_valid_r);
        end
      end
      if (end_left) begin
        `HOLD_FACT(
            (u_core.u_desc_fifo.count_r == '0) && !u_core.u_merge.seg_valid_r
            && (u_core.u_low.valid_r == '0) && !u_core.u_emit.desc_valid_r
            && (kind_r[INDEX_W'(made_r-1'b1)] == OUT_SLICE_END) && (made_r != '0));
        if (!u_core.item_valid_r || (u_core.item_r.kind != OUT_SLICE_END)) begin
          `HOLD_FACT(!u_core.item_valid_r);
        end
      end
      if (ended_r) begin
        `HOLD_FACT(!u_core.item_valid_r && (taken_r == made_r) && done);
      end

      // every verdict is owed a mark until the mark reaches the hold, and the stop's verdict is
      // owed the mark of the slice end
      `HOLD_FACT(
          32'(u_core.u_hold.ahead_r) + 32'(u_core.u_emit.bits_valid_r)
          == 32'(marks) + 32'(stop_done_r && !end_queued_r));
      `HOLD_FACT(
          !u_core.u_emit.bits_valid_r || (u_core.u_emit.desc_valid_r
          && (u_core.u_emit.desc_r.kind == DESC_BITS)));

      // descriptor credit, FIFO and packer
      `HOLD_FACT(32'(u_core.u_desc_fifo.count_r) + 32'(u_core.u_merge.seg_valid_r) + 32'($countones(
                 u_core.u_low.valid_r)) + 32'(u_core.u_emit.desc_valid_r) <= 4);
      `HOLD_FACT(
          32'(u_core.u_desc_fifo.wr_ptr_r) == (32'(u_core.u_desc_fifo.rd_ptr_r)
          + 32'(u_core.u_desc_fifo.count_r)) % 4);
      if (u_core.u_pack.end_marked_r) begin
        `HOLD_FACT((u_core.u_desc_fifo.count_r != '0) && (queued[0].kind == DESC_END));
      end

      // A macroblock in progress holds no more uncommitted words than the data items it has
      // given, and those are fewer than the items of the slice, so the hold takes the next one.
      `HOLD_FACT(words_ok);
      `HOLD_FACT(32'(mb_data_r) <= MB_ROOM);
      `HOLD_FACT((mb_data_r == '0) || (32'(mb_data_r) < 32'(made_r)));
      if (u_core.u_hold.ahead_r == '0) begin
        `HOLD_FACT(
            32'(uncommitted) + 32'(u_core.u_hold.fifo_count) - 32'(fifo_committed)
            + 32'(u_core.item_valid_r && (u_core.item_r.kind == OUT_DATA)) <= 32'(mb_data_r));
      end

      // data without a verdict has the end of its macroblock still to come
      if (u_core.u_pack.end_marked_r || end_left
          || (u_core.item_valid_r && (u_core.item_r.kind == OUT_MB_MARK))) begin
        `HOLD_FACT(mb_data_r == '0);
      end
      if (open_data) begin
        `HOLD_FACT(verdict_ahead || (stop_done_r && end_unmarked));
      end
      if (u_core.u_merge.seg_valid_r && (u_core.u_merge.seg_r.kind == SEG_BINS)
          && !u_core.u_merge.seg_r.mb_end) begin
        `HOLD_FACT(phase == PHASE_BINS);
      end
      for (int stage = 0; stage < LOW_STAGES; stage++) begin
        if (u_core.u_low.valid_r[stage] && (u_core.u_low.info_r[stage].kind == SEG_BINS)
            && !u_core.u_low.info_r[stage].mb_end) begin
          logic later_end;
          later_end = (phase == PHASE_BINS) || (u_core.u_merge.seg_valid_r
              && (u_core.u_merge.seg_r.kind == SEG_BINS) && u_core.u_merge.seg_r.mb_end);
          for (int newer = 0; newer < stage; newer++) begin
            later_end |= u_core.u_low.valid_r[newer]
                && (u_core.u_low.info_r[newer].kind == SEG_BINS) && u_core.u_low.info_r[newer].mb_end;
          end
          `HOLD_FACT(later_end);
        end
      end
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      // every item once, in the packer's order and unchanged
`ifndef JOIN_PROGRESS
      if (made) begin
        `HOLD_FACT(item.data[0][4:0] == made_r);
      end
      if (take) begin
        `HOLD_FACT(taken_r != made_r);
        `HOLD_FACT(out_item.data[0][4:0] == taken_r);
        `HOLD_FACT(out_item.kind == kind_r[taken_r]);
        `HOLD_FACT(out_item.count == count_r[taken_r]);
        if (out_item.kind != OUT_DATA) begin
          `HOLD_FACT(out_item.bin_count[4:0] == bins_r[taken_r]);
        end
      end
      if (out_wait_r) begin
        `HOLD_FACT(out_valid && same_item);
      end
      `HOLD_FACT(!verdict_valid || !verdict_pcm);

      // the hold's own rules
      `HOLD_FACT(!u_core.u_hold.fifo_push || !u_core.u_hold.fifo_full);
      `HOLD_FACT(!u_core.u_hold.fifo_open || (u_core.u_hold.ahead_r == '0));
      `HOLD_FACT(!(u_core.u_hold.take && u_core.u_hold.stage && u_core.u_hold.read_pending_r));
      `HOLD_FACT(!u_core.u_hold.side_pop || u_core.u_hold.side_valid);
      `HOLD_FACT(!u_core.u_hold.write || (32'(u_core.u_hold.held_r) < HOLD_WORDS));
`endif

`ifndef JOIN_SAFETY
      if (32'(cycle_r) >= DEADLINE) begin
        assert (ended_r && (taken_r == made_r) && idle);
      end

      // every word in use and committed, so one must be read while the output FIFO has room
      if ((32'(u_core.u_hold.held_r) == HOLD_WORDS)
          && (32'(POINTER_W'(u_core.u_hold.commit_addr_r - u_core.u_hold.read_addr_r)) == HOLD_WORDS)
          && (32'(u_core.u_hold.fifo_count) + 32'(u_core.u_hold.read_pending_r) < 4)) begin
        assert (u_core.u_hold.read);
      end
`endif
    end
    cover (rst_n && ended_r);
  end

endmodule
