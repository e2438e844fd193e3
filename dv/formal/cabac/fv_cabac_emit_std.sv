// The emit stage fed with the chunks of the bin-serial low update, against the low register,
// outstanding count and PutBit of clause 9.3.4.2 of the standard, on one slice of segments.
// One bit of the stream is followed, and the invariants tie the head and the run of 1s of the
// emit stage to the outstanding count of the standard.
module fv_cabac_emit_std
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_std_pkg::*;
#(
    parameter int unsigned COUNT_W      = STD_COUNT_W,
    parameter int unsigned EVENTS_LIMIT = 4000,
    parameter int unsigned BINS         = SEG_SLOTS + SEG_BYPASS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                  i_valid,
    input logic        [$clog2(BINS+1)-1:0]      i_count,
    input logic        [          BINS-1:0][1:0] i_kind,
    input logic        [          BINS-1:0]      i_bin,
    input logic        [          BINS-1:0]      i_lps,
    input logic        [          BINS-1:0][7:0] i_range_lps,
    input logic                                  i_mb_end,
    input slice_info_t                           i_slice,
    input logic        [       COUNT_W-1:0]      i_position
);

  localparam logic [1:0] BIN_REGULAR = 2'd0;
  localparam logic [1:0] BIN_BYPASS = 2'd1;
  localparam logic [1:0] BIN_TERMINATE = 2'd2;
  localparam int unsigned WIDE = LOW_W + CHUNK_W;

  logic                first_r = 1'b1;
  logic  [COUNT_W-1:0] position_r;
  feed_e               feed;
  logic                coded;
  logic                desc_valid;
  desc_t               desc;
  logic  [COUNT_W-1:0] given_before;
  logic  [COUNT_W-1:0] given;
  logic                known_before;
  logic                known;
  logic                value;
  logic  [COUNT_W-1:0] place;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      position_r <= i_position;
    end
  end

  assign place = position_r - 1'b1;

  // range, low and events of the standard, and the bin-serial low of the four-bin coder
  logic      [IRANGE_W-1:0] range_r;
  logic      [   LOW_W-1:0] low_r;
  logic      [ COUNT_W-1:0] events_r;
  standard_t                standard_r;

  logic      [IRANGE_W-1:0] range_nxt;
  logic      [    WIDE-1:0] wide;
  logic      [ SHIFT_W-1:0] shift;
  logic                     stop;
  standard_t                standard_nxt;
  logic                     legal;

  always_comb begin
    standard_t                state;
    logic      [IRANGE_W-1:0] range;
    logic      [IRANGE_W-1:0] range_mps;
    logic      [IRANGE_W-1:0] addend;
    logic      [         7:0] range_lps;
    logic      [RENORM_W-1:0] bin_shift;
    logic                     terminate;
    range = range_r;
    legal = 1'b1;
    state = standard_r;
    wide  = WIDE'(low_r);
    shift = '0;
    stop  = 1'b0;
    for (int index = 0; index < BINS; index++) begin
      if (index < 32'(i_count)) begin
        if (i_kind[index] == BIN_BYPASS) begin
          wide  = (wide << 1) + (i_bin[index] ? WIDE'(range) : '0);
          state = encode_bypass(state, i_bin[index], range, position_r);
          shift = shift + 1'b1;
        end else begin
          // any rLPS that keeps an MPS to one shift and an LPS to six, 2 for a terminate bin
          terminate = i_kind[index] == BIN_TERMINATE;
          range_lps = terminate ? 8'd2 : i_range_lps[index];
          range_mps = range - IRANGE_W'(range_lps);
          if (index < 32'(i_count) && !terminate && (range_mps < IRANGE_W'(128))) begin
            legal = 1'b0;
          end
          if (terminate ? i_bin[index] : i_lps[index]) begin
            addend    = range_mps;
            bin_shift = '0;
            for (int step = 0; step < 7; step++) begin
              if ((IRANGE_W'(range_lps) << bin_shift) < IRANGE_W'(256)) begin
                bin_shift = bin_shift + 1'b1;
              end
            end
            range = IRANGE_W'(range_lps) << bin_shift;
          end else begin
            addend    = '0;
            bin_shift = RENORM_W'(range_mps < IRANGE_W'(256));
            range     = range_mps << bin_shift;
          end
          wide      = (wide + WIDE'(addend)) << bin_shift;
          state.low = state.low + LOW_W'(addend);
          shift     = shift + SHIFT_W'(bin_shift);
          for (int step = 0; step < 7; step++) begin
            if (step < 32'(bin_shift)) begin
              state = renorm(state, position_r);
            end
          end
          // EncodeFlush after a terminate bin of value 1: PutBit, then two written bits
          if ((i_kind[index] == BIN_TERMINATE) && i_bin[index]) begin
            wide  = wide << FLUSH_SHIFT;
            shift = shift + SHIFT_W'(FLUSH_SHIFT);
            stop  = 1'b1;
            state = encode_flush(state, position_r);
          end
        end
      end
    end
    range_nxt    = range;
    standard_nxt = state;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_r    <= IRANGE_W'(510);
      low_r      <= '0;
      events_r   <= '0;
      standard_r <= '0;
    end else begin
      if (coded) begin
        range_r    <= range_nxt;
        low_r      <= wide[LOW_W-1:0];
        events_r   <= events_r + COUNT_W'(shift) + COUNT_W'(stop);
        standard_r <= standard_nxt;
      end
    end
  end

  fv_cabac_emit_drive #(
      .COUNT_W(COUNT_W)
  ) u_drive (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_chunk       (wide[WIDE-1:LOW_W]),
      .i_shift       (shift),
      .i_stop        (stop),
      .i_mb_end      (i_mb_end),
      .i_low         (wide[LOW_W-1:0]),
      .i_bin_total   (SEG_BINS_W'(i_count)),
      .i_slice       (i_slice),
      .i_position    (position_r),
      .o_feed        (feed),
      .o_coded       (coded),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .o_given_before(given_before),
      .o_given       (given),
      .o_known_before(known_before),
      .o_known       (known),
      .o_value       (value)
  );

  // the stream bit at the followed place as each side holds it now
  logic [COUNT_W-1:0] head_place;
  logic               head_valid;
  logic [COUNT_W-1:0] pending;
  logic [COUNT_W-1:0] total;
  logic               standard_bit;
  logic               core_bit;

  assign head_valid = u_drive.u_emit.head_valid_r;
  assign head_place = u_drive.u_emit.head_dropped_r ? '0 : given + 1'b1;
  assign pending    = COUNT_W'(head_valid && !u_drive.u_emit.head_dropped_r) + COUNT_W'(u_drive.u_emit.ones_r);
  assign total = given + COUNT_W'(u_drive.u_emit.events_r) + pending;

  always_comb begin
    if (position_r < standard_r.written) begin
      standard_bit = standard_r.value;
    end else begin
      standard_bit = position_r != standard_r.written;
    end
    if (place < given) begin
      core_bit = value;
    end else begin
      core_bit = !(head_valid && (position_r == head_place));
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == !first_r);
    if (first_r) begin
      assume (i_position != '0);
    end
    // a segment as the merge gives it: up to four regular or terminate bins and up to eight
    // bypass bins, and a terminate bin of value 1 only at its end
    if (coded) begin
      int unsigned regular;
      int unsigned bypass;
      regular = 0;
      bypass  = 0;
      assume (i_count != '0 && 32'(i_count) <= BINS);
      for (int index = 0; index < BINS; index++) begin
        if (index < 32'(i_count)) begin
          assume (i_kind[index] inside {BIN_REGULAR, BIN_BYPASS, BIN_TERMINATE});
          if (i_kind[index] == BIN_BYPASS) begin
            bypass++;
          end else begin
            regular++;
          end
          if (i_kind[index] == BIN_REGULAR) begin
            assume (i_range_lps[index] >= 8'd4);
          end
          if ((i_kind[index] == BIN_TERMINATE) && i_bin[index]) begin
            assume (index + 1 == 32'(i_count));
          end
        end
      end
      assume (legal);
      assume (regular <= SEG_SLOTS);
      assume (bypass <= SEG_BYPASS);
      assume (32'(events_r) + SHIFT_MAX + 1 < EVENTS_LIMIT);
    end
    // macroblocks stay below the size limit, so none is aborted
    assume (!u_drive.u_emit.abort);
  end

  always_comb begin
    if (!first_r) begin
      assert (range_r >= IRANGE_W'(256) && range_r <= IRANGE_W'(510));
      assert (11'(standard_r.low) + 11'(range_r) <= 11'd1024);
      assert (standard_r.written <= events_r && standard_r.outstanding <= events_r);
      assert (standard_r.written + standard_r.outstanding == events_r);
      assert (total == events_r);
      assert (given <= events_r);
      assert (position_r != '0);
      // the first bit of the slice stays 0, because low plus range never passes 510
      if ((standard_r.written == '0) && (standard_r.outstanding != '0)) begin
        assert (standard_r.outstanding < COUNT_W'(8));
        assert (12'(standard_r.low) + 12'(range_r) + (12'd2 << standard_r.outstanding) <= 12'd512);
      end
      if (events_r == '0) begin
        assert (standard_r == '0 && low_r == '0);
      end
      if (u_drive.u_emit.desc_valid_r) begin
        assert (desc.kind == ((feed == FEED_DONE) ? DESC_END
            : (feed == FEED_BINS && events_r == '0) ? DESC_START : DESC_BITS)
            || (feed == FEED_BINS && events_r == '0 && desc.kind == DESC_BITS));
      end
      if (desc_valid && (desc.kind == DESC_BITS)) begin
        assert (34'(given_before) + 34'(desc.lead_valid) + 34'(desc.run_length) + 34'(desc.tail_length)
                <= 34'(events_r));
      end
      assert (u_drive.u_emit.ones_r <= OUTSTANDING_W'(events_r));
      assert (u_drive.u_emit.fv_events_r == (OUTSTANDING_W + 1)'(events_r));
      assert (!u_drive.u_emit.restore_r);
      assert (u_drive.u_emit.ones_snap_r <= OUTSTANDING_W'(events_r));
      if (feed == FEED_START) begin
        assert (events_r == '0 && standard_r == '0 && low_r == '0 && range_r == IRANGE_W'(510));
        assert (given_before == '0 && !known_before && !desc_valid);
        assert (!u_drive.u_emit.head_valid_r && !u_drive.u_emit.head_dropped_r && u_drive.u_emit.ones_r == '0);
      end else if (feed == FEED_BINS) begin
        assert (u_drive.u_emit.first_r == (events_r == '0));
      end
      if (u_drive.u_emit.first_r) begin
        assert (!head_valid && !u_drive.u_emit.head_dropped_r && u_drive.u_emit.ones_r == '0 && given == '0);
      end
      assert (u_drive.u_emit.events_r == (events_r != '0));
      assert (standard_r.known == (position_r < standard_r.written));
      assert (known == (place < given));
      if (standard_r.outstanding != '0) begin
        assert (standard_r.low < LOW_W'(512));
        assert (feed != FEED_BINS || low_r == standard_r.low + LOW_W'(512));
        assert (head_valid && (head_place == standard_r.written));
        assert (u_drive.u_emit.ones_r == OUTSTANDING_W'(standard_r.outstanding - 1'b1));
      end else begin
        assert (feed != FEED_BINS || low_r == standard_r.low);
        if (head_valid) begin
          assert (head_place < standard_r.written);
        end
      end
      if (u_drive.u_emit.head_dropped_r) begin
        assert (head_valid && (given == '0));
      end
      if (position_r < events_r) begin
        assert (standard_bit == core_bit);
      end
      if (feed inside {FEED_END, FEED_DONE}) begin
        assert (!head_valid && u_drive.u_emit.ones_r == '0);
        assert (standard_r.outstanding == '0);
        assert (given + 1'b1 == standard_r.written);
      end
      if (known && standard_r.known) begin
        assert (value == standard_r.value);
      end
    end
    cover (!first_r && (feed == FEED_DONE) && (events_r > COUNT_W'(40)));
  end
`else
  a_emit_std_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || first_r)
    known && standard_r.known |-> value == standard_r.value)
  else
    $error(
        "stream bit %0d is %0d after the emit stage and %0d in the standard",
        position_r,
        value,
        standard_r.value
    );

  a_emit_std_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || first_r)
    (position_r < events_r) |-> standard_bit == core_bit)
  else
    $error(
        "pending bit %0d is %0d after the emit stage and %0d in the standard",
        position_r,
        core_bit,
        standard_bit
    );

  a_emit_std_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || first_r)
    standard_r.outstanding != '0 |-> head_valid && (head_place == standard_r.written)
        && (u_drive.u_emit.ones_r == OUTSTANDING_W'(standard_r.outstanding - 1'b1)))
  else
    $error(
        "head at %0d with %0d ones, the standard has %0d outstanding bits at %0d",
        head_place,
        u_drive.u_emit.ones_r,
        standard_r.outstanding,
        standard_r.written
    );

  a_emit_std_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || first_r)
    (total == events_r) && ((feed != FEED_DONE) || (given + 1'b1 == standard_r.written)))
  else
    $error(
        "%0d bits given and %0d pending, the standard has written %0d",
        given,
        pending,
        standard_r.written
    );
`endif

endmodule
