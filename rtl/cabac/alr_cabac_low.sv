module alr_cabac_low
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic             i_restore,
    input logic [LOW_W-1:0] i_restore_low,

    input logic     i_seg_valid,
    input segment_t i_seg,

    output logic                    o_chunk_valid,
    output logic      [CHUNK_W-1:0] o_chunk,
    output seg_info_t               o_info,
    output pcm_info_t               o_pcm,
    output logic      [  LOW_W-1:0] o_low,

    output logic [2:0] o_in_flight
);

  localparam int unsigned TERMS = SEG_SLOTS + SEG_RUNS;

  // a segment with no addend shifts low by at most this to join the chunk before it
  localparam int unsigned JOIN_SHIFT_MAX = 15;
  localparam int unsigned JOIN_SHIFT_W = $clog2(JOIN_SHIFT_MAX + 1);

  typedef logic [WIDE_W-1:0] wide_t;

  // terms of the incoming segment
  terms_t                  terms_nxt;

  // reduction stage
  logic                    reduce_valid_r;
  wide_t                   sum_r;
  wide_t                   carry_r;
  seg_info_t               reduce_info_r;
  wide_t     [  TERMS-1:0] term;
  wide_t                   sum_nxt;
  wide_t                   carry_nxt;

  // segment without addends, joined to the chunk in front of it
  logic                    join_r;
  seg_info_t               join_info_r;
  logic                    join_ok;
  seg_info_t               join_info_nxt;
  logic                    join_now;
  logic                    ahead;
  wide_t                   join_wide;

  // low update and chunk
  logic                    chunk_valid_r;
  logic      [  LOW_W-1:0] low_r;
  logic      [CHUNK_W-1:0] chunk_r;
  seg_info_t               chunk_info_r;
  wide_t                   low_wide;
  logic                    restart;
  logic                    drop;

  // sample bytes of I_PCM segments, one register per stage
  pcm_info_t [        1:0] pcm_r;

  // three to two
  function automatic logic [1:0][WIDE_W-1:0] compress(wide_t first, wide_t second, wide_t third);
    logic [1:0][WIDE_W-1:0] result;
    result[0] = first ^ second ^ third;
    result[1] = WIDE_W'({(first & second) | (first & third) | (second & third), 1'b0});
    return result;
  endfunction

  // addends, products and positions
  always_comb begin
    logic [SEG_SLOTS-1:0][SLOT_SHIFT_W-1:0] slot_shift;
    logic [ SEG_RUNS-1:0][     SHIFT_W-1:0] position;
    logic [ IRANGE_W-1:0]                   run_range;

    terms_nxt           = '0;
    terms_nxt.kind      = i_seg.kind;
    terms_nxt.mb_end    = i_seg.mb_end;
    terms_nxt.stop      = i_seg.stop;
    terms_nxt.bin_total = i_seg.bin_total;
    terms_nxt.slice     = i_seg.slice;
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      slot_shift[lane] = '0;
      if (i_seg.slot_valid[lane]) begin
        slot_shift[lane] = SLOT_SHIFT_W'(i_seg.shift[lane])
            + (i_seg.flush[lane] ? SLOT_SHIFT_W'(FLUSH_SHIFT) : '0);
        if (i_seg.lps[lane]) begin
          terms_nxt.addend[lane] = i_seg.range[lane] - (i_seg.range_next[lane] >> i_seg.shift[lane]);
        end
      end
    end
    position[SEG_RUNS-1] = '0;
    for (int lane = SEG_SLOTS - 1; lane >= 0; lane--) begin
      position[lane] = position[lane+1] + SHIFT_W'(slot_shift[lane])
          + SHIFT_W'(i_seg.run_length[lane+1]);
    end
    terms_nxt.position = position;
    terms_nxt.shift    = position[0] + SHIFT_W'(i_seg.run_length[0]);
    for (int run = 0; run < SEG_RUNS; run++) begin
      run_range = (run == 0) ? i_seg.lead_range : i_seg.range_next[(run+SEG_SLOTS-1)%SEG_SLOTS];
      terms_nxt.run_value[run] = PRODUCT_W'(run_range) * PRODUCT_W'(i_seg.run_bins[run]);
    end
  end

  // shifted terms, carry-save reduction of nine to two
  always_comb begin
    logic [1:0][WIDE_W-1:0] level_a;
    logic [1:0][WIDE_W-1:0] level_b;
    logic [1:0][WIDE_W-1:0] level_c;
    logic [1:0][WIDE_W-1:0] level_d;
    logic [1:0][WIDE_W-1:0] level_e;
    logic [1:0][WIDE_W-1:0] level_f;
    logic [1:0][WIDE_W-1:0] level_g;

    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      term[lane] = wide_t'(terms_nxt.addend[lane]) << terms_nxt.position[lane];
    end
    for (int run = 0; run < SEG_RUNS; run++) begin
      term[SEG_SLOTS+run] = wide_t'(terms_nxt.run_value[run]) << terms_nxt.position[run];
    end
    level_a   = compress(term[0], term[1], term[2]);
    level_b   = compress(term[3], term[4], term[5]);
    level_c   = compress(term[6], term[7], term[8]);
    level_d   = compress(level_a[0], level_a[1], level_b[0]);
    level_e   = compress(level_b[1], level_c[0], level_c[1]);
    level_f   = compress(level_d[0], level_d[1], level_e[0]);
    level_g   = compress(level_f[0], level_f[1], level_e[1]);
    sum_nxt   = level_g[0];
    carry_nxt = level_g[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      reduce_valid_r <= 1'b0;
    end else begin
      reduce_valid_r <= i_seg_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_seg_valid) begin
      sum_r <= sum_nxt;
      carry_r <= carry_nxt;
      reduce_info_r <= '{
          kind: terms_nxt.kind,
          shift: terms_nxt.shift,
          mb_end: terms_nxt.mb_end,
          stop: terms_nxt.stop,
          bin_total: CHUNK_BINS_W'(terms_nxt.bin_total),
          slice: terms_nxt.slice
      };
      join_info_r <= join_info_nxt;
    end
  end

  // A segment of MPS bins and bypass bins of value 0 adds nothing to low, so its chunk is the top
  // of low shifted. It goes to the emit stage from the reduce stage, together with the chunk in
  // front of it, so that the last segment of such a macroblock skips the chunk stage.
  assign ahead = reduce_valid_r && !join_now;

  always_comb begin
    join_ok = (i_seg.kind == SEG_BINS) && ((i_seg.slot_valid & i_seg.lps) == '0)
        && (i_seg.run_bins == '0) && (32'(terms_nxt.shift) <= JOIN_SHIFT_MAX);
    join_info_nxt = '{
        kind: SEG_BINS,
        shift: terms_nxt.shift,
        mb_end: i_seg.mb_end,
        stop: 1'b0,
        bin_total: CHUNK_BINS_W'(i_seg.bin_total),
        slice: i_seg.slice
    };
    if (ahead) begin
      join_ok &= (reduce_info_r.kind == SEG_BINS) && !reduce_info_r.stop && !reduce_info_r.mb_end
          && (32'(reduce_info_r.shift) + 32'(terms_nxt.shift) <= SHIFT_MAX);
      join_info_nxt.shift     = reduce_info_r.shift + terms_nxt.shift;
      join_info_nxt.bin_total = reduce_info_r.bin_total + CHUNK_BINS_W'(i_seg.bin_total);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      join_r <= 1'b0;
    end else if (i_seg_valid) begin
      join_r <= join_ok;
    end
  end

  assign join_now = reduce_valid_r && join_r;
  assign join_wide = wide_t'({chunk_valid_r ? chunk_r : '0, low_r})
      << JOIN_SHIFT_W'(reduce_info_r.shift);

  // Low update and chunk as one add. Its bits 9 to 0 are the only loop of the stage, and the
  // bits above them leave low, with the carry into the bits before them on top.
  assign drop = i_flush || i_restore;
  assign restart = (reduce_info_r.kind == SEG_START) || ((reduce_info_r.kind == SEG_PCM)
      && pcm_r[0].last);
  assign low_wide = (wide_t'(low_r) << reduce_info_r.shift) + sum_r + carry_r;

  always_ff @(posedge i_clk) begin
    if (i_seg_valid) begin
      pcm_r[0] <= '{pcm: i_seg.pcm, last: i_seg.pcm_last};
    end
    if (reduce_valid_r) begin
      pcm_r[1] <= pcm_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      low_r         <= '0;
      chunk_valid_r <= 1'b0;
    end else if (i_restore) begin
      low_r         <= i_restore_low;
      chunk_valid_r <= 1'b0;
    end else begin
      chunk_valid_r <= ahead;
      if (reduce_valid_r) begin
        low_r <= restart ? '0 : low_wide[LOW_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (reduce_valid_r) begin
      chunk_r      <= low_wide[WIDE_W-1:LOW_W];
      chunk_info_r <= reduce_info_r;
    end
  end

  assign o_chunk_valid = chunk_valid_r || join_now;
  assign o_chunk       = join_now ? join_wide[WIDE_W-1:LOW_W] : chunk_r;
  assign o_info        = join_now ? join_info_r : chunk_info_r;
  assign o_low         = join_now ? join_wide[LOW_W-1:0] : low_r;
  assign o_pcm         = pcm_r[1];
  assign o_in_flight   = 3'(reduce_valid_r) + 3'(chunk_valid_r);

`ifndef SYNTHESIS
  a_shift_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    i_seg_valid |-> 32'(terms_nxt.shift) <= SHIFT_MAX)
  else $error("segment shifts low by %0d", terms_nxt.shift);

  a_chunk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    chunk_valid_r |-> (chunk_r >> chunk_info_r.shift) <= CHUNK_W'(1))
  else $error("chunk %0h wider than its %0d shifts and a carry", chunk_r, chunk_info_r.shift);

  // segment rules that the low update relies on
  logic        segment_legal;
  int unsigned legal_bypass;
  int unsigned legal_flushes;

  always_comb begin
    segment_legal = i_seg.kind inside {SEG_BINS, SEG_START, SEG_END, SEG_PCM};
    legal_bypass  = 0;
    legal_flushes = 0;
    for (int run = 0; run < SEG_RUNS; run++) begin
      legal_bypass = legal_bypass + 32'(i_seg.run_length[run]);
      segment_legal &= (i_seg.run_bins[run] >> i_seg.run_length[run]) == '0;
    end
    segment_legal &= legal_bypass <= SEG_BYPASS;
    segment_legal &= (i_seg.lead_range >= IRANGE_W'(256)) && (i_seg.lead_range <= IRANGE_W'(510));
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      legal_flushes = legal_flushes + 32'(i_seg.flush[lane]);
      if (!i_seg.slot_valid[lane]) begin
        segment_legal &= (i_seg.run_length[lane+1] == '0) && !i_seg.flush[lane];
      end else begin
        segment_legal &= (i_seg.range[lane] >= IRANGE_W'(256))
                      && (i_seg.range[lane] <= IRANGE_W'(510));
        segment_legal &= (i_seg.range_next[lane] >= IRANGE_W'(256))
                      && (i_seg.range_next[lane] <= IRANGE_W'(510));
        segment_legal &= (i_seg.range_next[lane] >> i_seg.shift[lane]) < i_seg.range[lane];
        if (i_seg.flush[lane]) begin
          segment_legal &= i_seg.lps[lane] && (i_seg.shift[lane] == RENORM_W'(7));
        end else begin
          segment_legal &= 32'(i_seg.shift[lane]) <= 6;
        end
      end
    end
    segment_legal &= legal_flushes <= 1;
    if (i_seg.kind != SEG_BINS) begin
      segment_legal &= (i_seg.slot_valid == '0) && (legal_bypass == 0);
    end
  end

  a_segment_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop) i_seg_valid |-> segment_legal)
  else $error("segment breaks the rules of the low update");

  // shadow segments beside the stages
  segment_t  shadow_reduce_seg_r;
  seg_info_t shadow_reduce_info_r;
  seg_info_t shadow_chunk_info_r;
  wide_t     shadow_total_r;
  wide_t     shadow_chunk_r;

  function automatic int unsigned slot_shifts(logic valid, logic [RENORM_W-1:0] shift, logic flush);
    return valid ? 32'(shift) + (flush ? FLUSH_SHIFT : 0) : 0;
  endfunction

  // Positions are counted one shift at a time from the end of the segment. A run and the slot
  // after it share a position, because a regular bin adds before its shifts.
  function automatic logic [SEG_RUNS:0][SHIFT_W-1:0] serial_positions(
      logic [SEG_SLOTS-1:0] slot_valid, logic [SEG_SLOTS-1:0][RENORM_W-1:0] shift,
      logic [SEG_SLOTS-1:0] flush, logic [SEG_RUNS-1:0][SEG_BYPASS_W-1:0] run_length);
    logic [ SEG_RUNS:0][SHIFT_W-1:0] result;
    logic [SHIFT_W-1:0]              shifts;
    shifts = '0;
    for (int run = SEG_RUNS - 1; run >= 0; run--) begin
      if (run < SEG_SLOTS) begin
        for (
            int step = 0; step < slot_shifts(slot_valid[run], shift[run], flush[run]); step++
        ) begin
          shifts = shifts + 1'b1;
        end
      end
      result[run] = shifts;
      for (int bin = 0; bin < 32'(run_length[run]); bin++) begin
        shifts = shifts + 1'b1;
      end
    end
    result[SEG_RUNS] = shifts;
    return result;
  endfunction

  // bypass bins of a run coded one at a time from a low of zero, oldest bin on top
  function automatic logic [PRODUCT_W-1:0] serial_run(logic [IRANGE_W-1:0] run_range,
                                                      logic [SEG_BYPASS_W-1:0] length,
                                                      logic [SEG_BYPASS-1:0] run_bins);
    logic [PRODUCT_W-1:0] result;
    result = '0;
    for (int bin = SEG_BYPASS - 1; bin >= 0; bin--) begin
      if (bin < 32'(length)) begin
        result = (result << 1) + (run_bins[bin] ? PRODUCT_W'(run_range) : '0);
      end
    end
    return result;
  endfunction

  // bin-serial update of low over the segment, with the flush as two more shifts
  wide_t serial_total;
  logic  unused_reduce_seg;

  always_comb begin
    logic [IRANGE_W-1:0] addend;
    logic [IRANGE_W-1:0] run_range;
    addend       = '0;
    serial_total = wide_t'(low_r);
    for (int run = 0; run < SEG_RUNS; run++) begin
      run_range = shadow_reduce_seg_r.lead_range;
      if (run > 0) begin
        run_range = shadow_reduce_seg_r.range_next[run-1];
        if (shadow_reduce_seg_r.slot_valid[run-1]) begin
          addend = shadow_reduce_seg_r.range[run-1] - (shadow_reduce_seg_r.range_next[run-1] >> shadow_reduce_seg_r.shift[run-1]);
          if (shadow_reduce_seg_r.lps[run-1]) begin
            serial_total = serial_total + wide_t'(addend);
          end
          for (
              int step = 0;
              step < slot_shifts(
                  1'b1, shadow_reduce_seg_r.shift[run-1], shadow_reduce_seg_r.flush[run-1]
              );
              step++
          ) begin
            serial_total = serial_total << 1;
          end
        end
      end
      for (int bin = SEG_BYPASS - 1; bin >= 0; bin--) begin
        if (bin < 32'(shadow_reduce_seg_r.run_length[run])) begin
          serial_total = (serial_total << 1) + (shadow_reduce_seg_r.run_bins[run][bin] ? wide_t'(run_range) : '0);
        end
      end
    end
  end

  assign unused_reduce_seg = ^{shadow_reduce_seg_r.kind, shadow_reduce_seg_r.mb_end, shadow_reduce_seg_r.stop,
                             shadow_reduce_seg_r.bin_total, shadow_reduce_seg_r.slice};

  // fields of the segment that travel beside the stages
  seg_info_t input_info;

  always_comb begin
    logic [SEG_RUNS:0][SHIFT_W-1:0] position;
    position = serial_positions(i_seg.slot_valid, i_seg.shift, i_seg.flush, i_seg.run_length);
    input_info = '{
        kind: i_seg.kind,
        shift: position[SEG_RUNS],
        mb_end: i_seg.mb_end,
        stop: i_seg.stop,
        bin_total: CHUNK_BINS_W'(i_seg.bin_total),
        slice: i_seg.slice
    };
  end

  // terms against the segment
  logic terms_ok;

  always_comb begin
    logic [SEG_RUNS:0][SHIFT_W-1:0] position;
    position = serial_positions(i_seg.slot_valid, i_seg.shift, i_seg.flush, i_seg.run_length);
    terms_ok = terms_nxt.shift == position[SEG_RUNS];
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      terms_ok &= terms_nxt.addend[lane] == ((i_seg.slot_valid[lane]
                                            && i_seg.lps[lane])
          ? IRANGE_W'(i_seg.range[lane]
                      - (i_seg.range_next[lane] >> i_seg.shift[lane]))
          : '0);
    end
    for (int run = 0; run < SEG_RUNS; run++) begin
      terms_ok &= terms_nxt.position[run] == position[run];
      terms_ok &= terms_nxt.run_value[run] == serial_run(
          (run == 0) ? i_seg.lead_range : i_seg.range_next[(run+SEG_SLOTS-1)%SEG_SLOTS],
          i_seg.run_length[run],
          i_seg.run_bins[run]
      );
    end
  end

  // sum of the placed terms, for the tree
  wide_t terms_total;

  always_comb begin
    terms_total = '0;
    for (int index = 0; index < TERMS; index++) begin
      terms_total = terms_total + term[index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_seg_valid) begin
      shadow_reduce_seg_r  <= i_seg;
      shadow_reduce_info_r <= input_info;
      shadow_total_r       <= terms_total;
    end
    if (reduce_valid_r) begin
      shadow_chunk_info_r <= shadow_reduce_info_r;
      shadow_chunk_r      <= serial_total;
    end
  end

  a_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    i_seg_valid |-> terms_ok && (terms_nxt.kind == input_info.kind))
  else $error("terms do not hold the addends, run values and positions of their segment");

  a_tree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    reduce_valid_r |-> (sum_r + carry_r == shadow_total_r) && (reduce_info_r == shadow_reduce_info_r))
  else $error("carry-save pair differs from the sum of the terms");

  a_pcm_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    reduce_valid_r |-> (pcm_r[0].pcm == shadow_reduce_seg_r.pcm)
        && (pcm_r[0].last == shadow_reduce_seg_r.pcm_last))
  else $error("sample byte separated from its segment");

  a_low_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    chunk_valid_r |-> (low_r == (((chunk_info_r.kind == SEG_START)
        || ((chunk_info_r.kind == SEG_PCM) && pcm_r[1].last)) ? '0
        : shadow_chunk_r[LOW_W-1:0])))
  else $error("low %0h differs from the bin-serial update %0h", low_r, shadow_chunk_r[LOW_W-1:0]);

  // A joined segment adds nothing, and its chunk follows the chunk in front of it.
  wide_t join_serial;

  assign join_serial = ((chunk_valid_r ? wide_t'(shadow_chunk_r[WIDE_W-1:LOW_W]) : '0)
      << (32'(reduce_info_r.shift) + LOW_W)) + serial_total;

  a_join_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    join_now |-> (sum_r == '0) && (carry_r == '0) && (reduce_info_r.kind == SEG_BINS))
  else $error("segment with addends joined to the chunk in front of it");

  a_join_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    join_now |-> (o_chunk == join_serial[WIDE_W-1:LOW_W]) && (o_low == join_serial[LOW_W-1:0])
        && (o_low == low_wide[LOW_W-1:0]) && (32'(o_info.shift) <= SHIFT_MAX)
        && (o_info.shift == (chunk_valid_r ? chunk_info_r.shift : '0) + reduce_info_r.shift)
        && (o_info.mb_end == reduce_info_r.mb_end) && !o_info.stop
        && (o_info.bin_total == (chunk_valid_r ? chunk_info_r.bin_total : '0)
                                + reduce_info_r.bin_total))
  else $error("joined chunk %0h differs from the bin-serial update", o_chunk);

  a_join_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    join_now && chunk_valid_r |-> (chunk_info_r.kind == SEG_BINS) && !chunk_info_r.stop
        && !chunk_info_r.mb_end)
  else $error("segment joined to a chunk that ends a macroblock or a slice");

  a_chunk_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    chunk_valid_r |-> (chunk_r == shadow_chunk_r[WIDE_W-1:LOW_W])
        && (chunk_info_r == shadow_chunk_info_r))
  else
    $error(
        "chunk %0h differs from the bin-serial update %0h", chunk_r, shadow_chunk_r[WIDE_W-1:LOW_W]
    );
`endif

endmodule
