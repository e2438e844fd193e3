// The emit stage against the stream as a binary number, on one slice of any chunks that keep
// the stream within its code interval. One bit of the stream is followed, and the invariants
// tie the head and the run of 1s of the emit stage to the pending bits of the stream.
module fv_cabac_emit_stream
  import alr_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_std_pkg::*;
#(
    parameter int unsigned COUNT_W      = STD_COUNT_W,
    parameter int unsigned EVENTS_LIMIT = 4000,
    parameter bit          FOLLOWED     = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_valid,
    input logic        [   CHUNK_W-1:0] i_chunk,
    input logic        [   SHIFT_W-1:0] i_shift,
    input logic                         i_stop,
    input logic                         i_mb_end,
    input logic        [     LOW_W-1:0] i_low,
    input logic        [SEG_BINS_W-1:0] i_bin_total,
    input slice_info_t                  i_slice,
    input logic        [   COUNT_W-1:0] i_position
);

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

  fv_cabac_emit_drive #(
      .COUNT_W(COUNT_W)
  ) u_drive (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_chunk       (i_chunk),
      .i_shift       (i_shift),
      .i_stop        (i_stop),
      .i_mb_end      (i_mb_end),
      .i_low         (i_low),
      .i_bin_total   (i_bin_total),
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

  logic [COUNT_W-1:0] length;
  logic [COUNT_W-1:0] final_place;
  logic               stream_head;
  logic               stream_known;
  logic               stream_value;

  fv_cabac_stream u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_position  (position_r),
      .i_valid     (coded),
      .i_chunk     (i_chunk),
      .i_shift     (i_shift),
      .i_stop      (i_stop),
      .o_length    (length),
      .o_final     (final_place),
      .o_head_valid(stream_head),
      .o_known     (stream_known),
      .o_value     (stream_value)
  );

`ifdef FORMAL
  // chunks of a stream that stays within its code interval: the first bit is a 0 that no carry
  // reaches, a carry finds a head, and the chunk with the stop bit holds the terminate bin's 7
  // shifts and the flush's 2
  always_comb begin
    assume (i_rst_n == !first_r);
    if (first_r) begin
      assume (i_position != '0);
    end
    if (coded) begin
      assume (32'(i_shift) <= SHIFT_MAX);
      assume ((i_chunk >> i_shift) <= CHUNK_W'(1));
      assume (!i_stop || 32'(i_shift) >= 9);
      if (length == '0) begin
        assume (!i_chunk[i_shift] && ((i_shift == '0) || !i_chunk[i_shift-1'b1]));
      end
      if (i_chunk[i_shift]) begin
        assume (stream_head && (final_place != '0));
      end
      assume (32'(length) + SHIFT_MAX + 1 < EVENTS_LIMIT);
    end
    // macroblocks stay below the size limit, so none is aborted
    assume (!u_drive.u_emit.abort);
  end

  logic [COUNT_W-1:0] pending;

  assign pending = COUNT_W'(u_drive.u_emit.head_valid_r && !u_drive.u_emit.head_dropped_r)
      + COUNT_W'(u_drive.u_emit.ones_r);

  // The invariants without the followed bit. The task that checks the followed bit assumes
  // them, because the task without it proves them on their own.
  logic counts_ok;

  always_comb begin
    counts_ok = position_r != '0;
    counts_ok &= final_place <= length;
    counts_ok &= !stream_head || (final_place < length);
    counts_ok &= u_drive.u_emit.ones_r <= OUTSTANDING_W'(length);
    counts_ok &= u_drive.u_emit.ones_snap_r <= OUTSTANDING_W'(length);
    counts_ok &= u_drive.u_emit.fv_events_r == (OUTSTANDING_W + 1)'(length);
    counts_ok &= !u_drive.u_emit.restore_r;
    counts_ok &= u_drive.u_emit.events_r == (length != '0);
    if (u_drive.u_emit.desc_valid_r) begin
      counts_ok &= (desc.kind == ((feed == FEED_DONE) ? DESC_END
          : (feed == FEED_BINS && length == '0) ? DESC_START : DESC_BITS))
          || (feed == FEED_BINS && length == '0 && desc.kind == DESC_BITS);
    end
    if (desc_valid && (desc.kind == DESC_BITS)) begin
      counts_ok &= 34'(given_before) + 34'(desc.lead_valid) + 34'(desc.run_length)
          + 34'(desc.tail_length) <= 34'(length);
    end
    if (feed == FEED_START) begin
      counts_ok &= (length == '0) && (final_place == '0) && !stream_head;
      counts_ok &= (given_before == '0) && !known_before && !desc_valid;
      counts_ok &= !u_drive.u_emit.head_valid_r && !u_drive.u_emit.head_dropped_r && (u_drive.u_emit.ones_r == '0);
    end else if (feed == FEED_BINS) begin
      counts_ok &= u_drive.u_emit.first_r == (length == '0);
    end
    if (length == '0) begin
      counts_ok &= (final_place == '0) && !stream_head;
      counts_ok &= !u_drive.u_emit.head_valid_r && !u_drive.u_emit.head_dropped_r && (u_drive.u_emit.ones_r == '0);
      counts_ok &= given == '0;
    end

    // the head and the run of 1s are the pending bits of the stream
    counts_ok &= u_drive.u_emit.head_valid_r == stream_head;
    counts_ok &= u_drive.u_emit.head_dropped_r == (stream_head && (final_place == '0));
    counts_ok &= given == ((final_place == '0) ? '0 : final_place - 1'b1);
    counts_ok &= given + COUNT_W'(length != '0) + pending == length;
    if (feed inside {FEED_END, FEED_DONE}) begin
      counts_ok &= !stream_head && (final_place == length);
    end
  end

  always_comb begin
    if (!first_r) begin
      if (FOLLOWED) begin
        assume (counts_ok);

        // the followed bit
        assert (known == (place < given));
        if ((position_r >= final_place) && (position_r < length)) begin
          assert (stream_value == !(stream_head && (position_r == final_place)));
        end
        if (known && stream_known) begin
          assert (value == stream_value);
        end
      end else begin
        assert (counts_ok);
      end
    end
    cover (!first_r && (feed == FEED_DONE) && (length > COUNT_W'(40)));
  end
`else
  logic [COUNT_W-1:0] pending;

  assign pending = COUNT_W'(u_drive.u_emit.head_valid_r && !u_drive.u_emit.head_dropped_r)
      + COUNT_W'(u_drive.u_emit.ones_r);

  a_emit_stream_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || first_r)
    (u_drive.u_emit.head_valid_r == stream_head)
        && (u_drive.u_emit.head_dropped_r == (stream_head && (final_place == '0))))
  else
    $error(
        "head %0d of the emit stage, the stream has %0d at %0d",
        u_drive.u_emit.head_valid_r,
        stream_head,
        final_place
    );

  a_emit_stream_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || first_r)
    (given == ((final_place == '0) ? '0 : final_place - 1'b1))
        && (given + COUNT_W'(length != '0) + pending == length))
  else
    $error(
        "%0d bits given and %0d pending, the stream has %0d final of %0d",
        given,
        pending,
        final_place,
        length
    );

  a_emit_stream_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || first_r)
    known && stream_known |-> value == stream_value)
  else
    $error(
        "stream bit %0d is %0d after the emit stage and %0d in the stream",
        position_r,
        value,
        stream_value
    );
`endif

endmodule
