module fv_cabac_pack_bit
  import alr_pkg::*;
  import alr_cabac_pkg::*;
#(
    parameter int unsigned     COUNT_W    = 12,
    parameter longint unsigned RUN_LIMIT  = 1000,
    parameter longint unsigned BITS_LIMIT = 3000
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_valid,
    input logic                     i_lead_valid,
    input logic                     i_lead_bit,
    input logic [OUTSTANDING_W-1:0] i_run_length,
    input logic [       TAIL_W-1:0] i_tail,
    input logic [   TAIL_LEN_W-1:0] i_tail_length,
    input logic                     i_last,
    input logic                     i_align,
    input logic                     i_mark,
    input logic                     i_restore,
    input logic                     i_out_ready,
    input logic [      COUNT_W-1:0] i_position
);

  typedef enum logic [1:0] {
    FEED_START = 2'd0,
    FEED_BITS  = 2'd1,
    FEED_END   = 2'd2,
    FEED_DONE  = 2'd3
  } feed_e;

  logic                    first_r = 1'b1;
  logic      [COUNT_W-1:0] position_r;
  feed_e                   feed_r;
  logic                    held_r;
  logic                    held_last_r;
  desc_t                   held_desc_r;
  logic                    desc_valid;
  desc_t                   desc;
  logic                    desc_pop;
  logic                    item_valid;
  out_item_t               item;
  logic                    pack_busy;
  logic                    take;
  logic                    fresh;

  // one stream bit, chosen freely, is followed from the descriptors to the bytes
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      position_r <= i_position;
    end
  end

  // a descriptor stays at the head until the packer pops it
  always_comb begin
    desc             = '0;
    desc.lead_valid  = i_lead_valid;
    desc.lead_bit    = i_lead_bit;
    desc.run_length  = i_run_length;
    desc.tail        = i_tail;
    desc.tail_length = i_tail_length;
    desc.align       = i_align;
    desc.mark        = i_mark;
    unique case (feed_r)
      FEED_START: desc.kind = DESC_START;
      FEED_END:   desc.kind = DESC_END;
      default:    desc.kind = DESC_BITS;
    endcase
    if (held_r) begin
      desc = held_desc_r;
    end
  end

  assign desc_valid = held_r || (i_valid && (feed_r != FEED_DONE));
  assign fresh      = desc_valid && !held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_r <= FEED_START;
      held_r <= 1'b0;
    end else begin
      held_r <= desc_valid && !desc_pop;
      if (desc_valid && desc_pop) begin
        unique case (feed_r)
          FEED_START: feed_r <= FEED_BITS;
          FEED_BITS:  feed_r <= (held_r ? held_last_r : i_last) ? FEED_END : FEED_BITS;
          default:    feed_r <= FEED_DONE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!held_r) begin
      held_desc_r <= desc;
      held_last_r <= i_last;
    end
  end

  alr_cabac_pack u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_restore   (i_restore),
      .i_desc_valid(desc_valid),
      .o_desc_pop  (desc_pop),
      .i_desc      (desc),
      .i_out_ready (i_out_ready),
      .o_out_valid (item_valid),
      .o_out_item  (item),
      .o_busy      (pack_busy)
  );

  // A descriptor holds its lead bit, then run_length copies of the other value, then its tail,
  // oldest bit first. The followed bit is taken from the descriptor that holds it.
  function automatic logic bit_of(desc_t bits, logic [COUNT_W-1:0] place);
    if (bits.lead_valid && (place == '0)) begin
      return bits.lead_bit;
    end else if (place < COUNT_W'(bits.lead_valid) + COUNT_W'(bits.run_length)) begin
      return !bits.lead_bit;
    end
    return bits.tail[TAIL_W-1-32'(place-COUNT_W'(bits.lead_valid)-COUNT_W'(bits.run_length))];
  endfunction

  logic [COUNT_W-1:0] bits_r;
  logic [COUNT_W-1:0] bits_nxt;
  logic [COUNT_W-1:0] desc_length;
  logic [COUNT_W-1:0] start;
  logic [COUNT_W-1:0] offset;
  logic               desc_bit;
  logic               known_r;
  logic               known_nxt;
  logic               expected_r;
  logic               expected_nxt;
  logic               holds;
  logic               known;
  logic               expected;

  // an I_PCM sample starts on a byte boundary, so the stream is padded with 0s up to it
  always_comb begin
    desc_length = COUNT_W'(desc.lead_valid) + COUNT_W'(desc.run_length)
        + COUNT_W'(desc.tail_length);
    start = bits_r;
    if (desc.align && (bits_r[2:0] != 3'd0)) begin
      start = {bits_r[COUNT_W-1:3] + 1'b1, 3'd0};
    end
    offset   = position_r - start;
    desc_bit = (position_r >= start) && bit_of(desc, offset);
  end

  // the packer may place bits in the cycle in which their descriptor arrives
  assign holds = fresh && (desc.kind == DESC_BITS) && (position_r >= bits_r)
      && (position_r < start + desc_length);
  assign known = known_r || holds;
  assign expected = known_r ? expected_r : desc_bit;

  always_comb begin
    bits_nxt     = bits_r;
    known_nxt    = known_r;
    expected_nxt = expected_r;
    if (fresh && (desc.kind == DESC_BITS)) begin
      bits_nxt = start + desc_length;
      if (holds) begin
        known_nxt    = 1'b1;
        expected_nxt = desc_bit;
      end
    end
  end

  // bytes of the packer, counted in bits
  logic [COUNT_W-1:0] out_bits_r;
  logic [COUNT_W-1:0] out_bits_nxt;
  logic               ended_r;
  logic [COUNT_W-1:0] out_offset;
  logic               seen_r;
  logic               seen_nxt;

  assign take       = item_valid && i_out_ready;
  assign out_offset = position_r - out_bits_r;

  always_comb begin
    out_bits_nxt = out_bits_r;
    seen_nxt     = seen_r;
    if (take && (item.kind inside {OUT_DATA, OUT_MB_MARK})) begin
      out_bits_nxt = out_bits_r + COUNT_W'(8 * item.count);
      if ((position_r >= out_bits_r) && (out_offset < COUNT_W'(8 * item.count))) begin
        seen_nxt = 1'b1;
      end
    end
  end

  // An abort returns the stream to the last mark. The bytes given since then are dropped by
  // the hold, so the counts of the harness return with the packer.
  logic [COUNT_W-1:0] bits_snap_r;
  logic [COUNT_W-1:0] out_bits_snap_r;
  logic               known_snap_r;
  logic               seen_snap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bits_r          <= '0;
      known_r         <= 1'b0;
      expected_r      <= 1'b0;
      out_bits_r      <= '0;
      seen_r          <= 1'b0;
      ended_r         <= 1'b0;
      bits_snap_r     <= '0;
      out_bits_snap_r <= '0;
      known_snap_r    <= 1'b0;
      seen_snap_r     <= 1'b0;
    end else if (i_restore) begin
      bits_r     <= bits_snap_r;
      known_r    <= known_snap_r;
      out_bits_r <= out_bits_snap_r;
      seen_r     <= seen_snap_r;
    end else begin
      bits_r     <= bits_nxt;
      known_r    <= known_nxt;
      expected_r <= expected_nxt;
      out_bits_r <= out_bits_nxt;
      seen_r     <= seen_nxt;
      if (take && (item.kind == OUT_SLICE_END)) begin
        ended_r <= 1'b1;
      end
      if (u_pack.saved) begin
        bits_snap_r     <= bits_nxt;
        out_bits_snap_r <= out_bits_nxt;
        known_snap_r    <= known_nxt;
        seen_snap_r     <= seen_nxt;
      end
    end
  end

  logic out_bit;

  always_comb begin
    out_bit = 1'b0;
    if (out_offset < COUNT_W'(8)) begin
      out_bit = item.data[0][7-32'(out_offset)];
    end else if (out_offset < COUNT_W'(16)) begin
      out_bit = item.data[1][15-32'(out_offset)];
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == !first_r);
    assume (bits_r < COUNT_W'(BITS_LIMIT));
    if (!first_r && fresh && (feed_r == FEED_BITS)) begin
      assume (32'(i_tail_length) <= TAIL_W);
      assume (i_run_length < OUTSTANDING_W'(RUN_LIMIT));
      assume ((i_tail & ~({TAIL_W{1'b1}} << (TAIL_W - 32'(i_tail_length)))) == '0);
    end
    if (i_restore) begin
      assume (!first_r && (feed_r == FEED_BITS) && !held_r && !i_valid);
      assume (!u_pack.started_r && !u_pack.end_marked_r);
    end
  end

  // A step that does not finish a descriptor of bits takes 16 of its bits and gives a data item
  // of two bytes. The join proof counts on this to bound the steps of a slice by its bits.
  always_comb begin
    if (!first_r && u_pack.step && (desc.kind == DESC_BITS) && !u_pack.pad && !u_pack.done) begin
      assert (!desc_pop && item_valid && (item.kind == OUT_DATA) && (item.count == 2'd2));
      assert (32'(u_pack.chunk_length) == CHUNK_BITS);
    end
  end

  // the followed bit leaves in its place with its value, or as padding after the last bit
  always_comb begin
    if (!first_r && take && (item.kind inside {OUT_DATA, OUT_MB_MARK})
        && (position_r >= out_bits_r) && (out_offset < COUNT_W'(8 * item.count))) begin
      if (known) begin
        assert (out_bit == expected);
      end else begin
        assert (feed_r == FEED_END && !out_bit);
      end
    end
    if (!first_r && ended_r) begin
      assert (out_bits_r >= bits_r && out_bits_r < bits_r + COUNT_W'(8));
      assert (out_bits_r[2:0] == 3'd0);
      if (position_r < bits_r) begin
        assert (seen_r);
      end
    end
    cover (!first_r && ended_r && seen_r && position_r > COUNT_W'(40));
  end

  // how the packer's state follows the bits already scheduled, for the induction
  logic       [COUNT_W-1:0] consumed;
  logic                     pad_pending;
  logic       [COUNT_W-1:0] pad_left;
  logic       [COUNT_W-1:0] remaining;
  logic       [COUNT_W-1:0] acc_offset;
  logic       [COUNT_W-1:0] held_start;
  logic       [COUNT_W-1:0] snap_offset;
  logic                     held_bits;
  desc_kind_e               feed_kind;

  always_comb begin
    held_bits = held_r && (held_desc_r.kind == DESC_BITS);
    consumed  = '0;
    if (u_pack.started_r) begin
      consumed = COUNT_W'(held_desc_r.lead_valid)
          + COUNT_W'(held_desc_r.run_length - u_pack.run_left_r) + COUNT_W'(u_pack.tail_done_r);
    end
    pad_pending = held_bits && held_desc_r.align && !u_pack.started_r
        && (u_pack.acc_length_r != '0);
    pad_left = pad_pending ? COUNT_W'(4'd8 - 4'(u_pack.acc_length_r)) : '0;
    remaining = held_bits ? desc_length - consumed + pad_left : '0;
    acc_offset = position_r - out_bits_r;
    held_start = bits_r - desc_length;
    snap_offset = position_r - out_bits_snap_r;
    unique case (feed_r)
      FEED_START: feed_kind = DESC_START;
      FEED_END:   feed_kind = DESC_END;
      default:    feed_kind = DESC_BITS;
    endcase
  end

  always_comb begin
    if (!first_r && i_rst_n) begin
      if (u_pack.end_marked_r || (feed_r == FEED_DONE)) begin
        assert (u_pack.acc_length_r == '0);
        assert (out_bits_r >= bits_r && out_bits_r < bits_r + COUNT_W'(8));
      end else begin
        assert (out_bits_r + COUNT_W'(u_pack.acc_length_r) + remaining == bits_r);
        assert (out_bits_r <= bits_r && consumed <= desc_length);
      end
      assert ((u_pack.acc_r & (7'h7f >> u_pack.acc_length_r)) == '0);
      assert (out_bits_r[2:0] == 3'd0);
      assert (known_r == (position_r < bits_r));
      assert (seen_r == (position_r < out_bits_r));
      assert (!u_pack.started_r || held_bits);
      assert (!u_pack.end_marked_r || (held_r && (held_desc_r.kind == DESC_END)));
      assert (!held_r || (held_desc_r.kind == feed_kind));
      assert (!ended_r || ((feed_r == FEED_DONE) && !held_r));
      assert ((feed_r != FEED_DONE) || (!held_r && !u_pack.started_r && !u_pack.end_marked_r));
      assert ((feed_r != FEED_START) || ((bits_r == '0) && (out_bits_r == '0)
                                         && (u_pack.acc_length_r == '0)));
      assert (bits_r < COUNT_W'(BITS_LIMIT));
      if (held_bits) begin
        assert (32'(held_desc_r.tail_length) <= TAIL_W);
        assert (held_desc_r.run_length < OUTSTANDING_W'(RUN_LIMIT));
        assert (desc_length <= bits_r);
        assert ((held_desc_r.tail & ~({TAIL_W{1'b1}} << (TAIL_W - 32'(held_desc_r.tail_length))))
                == '0);
        if (u_pack.started_r) begin
          assert (u_pack.run_left_r <= held_desc_r.run_length);
          assert (u_pack.tail_done_r <= held_desc_r.tail_length);
          assert ((u_pack.tail_done_r == '0) || (u_pack.run_left_r == '0));
        end
        if ((position_r >= held_start) && (position_r < bits_r)) begin
          assert (expected_r == bit_of(held_desc_r, position_r - held_start));
        end
        if (pad_pending && (position_r < held_start) && (position_r >= held_start - pad_left)) begin
          assert (!expected_r);
        end
      end
      if ((position_r >= out_bits_r) && (acc_offset < COUNT_W'(u_pack.acc_length_r))) begin
        assert (u_pack.acc_r[6-32'(acc_offset)] == expected_r);
      end

      // the state saved at the last mark
      if (feed_r == FEED_BITS) begin
        assert (out_bits_snap_r <= bits_snap_r && bits_snap_r < out_bits_snap_r + COUNT_W'(8));
        assert (u_pack.acc_length_snap_r == 3'(bits_snap_r - out_bits_snap_r));
        assert (out_bits_snap_r[2:0] == 3'd0);
        assert ((u_pack.acc_snap_r & (7'h7f >> u_pack.acc_length_snap_r)) == '0);
        assert (bits_snap_r <= bits_r && out_bits_snap_r <= out_bits_r);
        assert (known_snap_r == (position_r < bits_snap_r));
        assert (seen_snap_r == (position_r < out_bits_snap_r));
        if ((position_r >= out_bits_snap_r) && (snap_offset < COUNT_W'(u_pack.acc_length_snap_r)))
        begin
          assert (u_pack.acc_snap_r[6-32'(snap_offset)] == expected_r);
        end
      end
    end
  end
`endif

endmodule
