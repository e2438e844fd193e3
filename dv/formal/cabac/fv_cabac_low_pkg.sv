// segment rules, expected terms and the reduce tree of the low-update proofs
package fv_cabac_low_pkg;

  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;

  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [SEG_RUNS-1:0][SHIFT_W-1:0] positions_t;

  // segments as the merge issues them
  function automatic logic legal(segment_t seg);
    logic        result;
    int unsigned bypass_total;
    int unsigned flushes;
    result       = seg.kind inside {SEG_BINS, SEG_START, SEG_END};
    bypass_total = 0;
    flushes      = 0;
    for (int run = 0; run < SEG_RUNS; run++) begin
      bypass_total = bypass_total + 32'(seg.run_length[run]);
      result &= 32'(seg.run_length[run]) <= SEG_BYPASS;
      result &= (seg.run_bins[run] >> seg.run_length[run]) == '0;
    end
    result &= bypass_total <= SEG_BYPASS;
    result &= (seg.lead_range >= IRANGE_W'(256)) && (seg.lead_range <= IRANGE_W'(510));
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      flushes = flushes + 32'(seg.flush[lane]);
      if (seg.slot_valid[lane]) begin
        result &= (seg.range[lane] >= IRANGE_W'(256)) && (seg.range[lane] <= IRANGE_W'(510));
        result &= (seg.range_next[lane] >= IRANGE_W'(256))
               && (seg.range_next[lane] <= IRANGE_W'(510));
        result &= (seg.range_next[lane] >> seg.shift[lane]) < seg.range[lane];
      end
      if (!seg.slot_valid[lane]) begin
        result &= (seg.run_length[lane+1] == '0) && !seg.flush[lane];
      end else if (seg.flush[lane]) begin
        result &= seg.lps[lane] && (seg.shift[lane] == RENORM_W'(7));
      end else begin
        result &= 32'(seg.shift[lane]) <= 6;
      end
    end
    result &= flushes <= 1;
    if (seg.kind != SEG_BINS) begin
      result &= (seg.slot_valid == '0) && (bypass_total == 0);
    end
    return result;
  endfunction

  function automatic logic [IRANGE_W-1:0] run_range(segment_t seg, int run);
    return (run == 0) ? seg.lead_range : seg.range_next[run-1];
  endfunction

  // A run of bypass bins coded from a low of zero leaves the range times its bins, read as a
  // binary number with the oldest bin on top.
  function automatic logic [PRODUCT_W-1:0] run_value(segment_t seg, int run);
    return PRODUCT_W'(run_range(seg, run)) * PRODUCT_W'(seg.run_bins[run]);
  endfunction

  // the first bins of a run coded one at a time from a low of zero
  function automatic logic [PRODUCT_W-1:0] run_serial(segment_t seg, int run,
                                                      logic [SEG_BYPASS_W-1:0] count);
    logic [PRODUCT_W-1:0] result;
    result = '0;
    for (int bin = SEG_BYPASS - 1; bin >= 0; bin--) begin
      if ((bin < 32'(seg.run_length[run])) && (bin + 32'(count) >= 32'(seg.run_length[run]))) begin
        result = (result << 1) + (seg.run_bins[run][bin] ? PRODUCT_W'(run_range(seg, run)) : '0);
      end
    end
    return result;
  endfunction

  function automatic logic [IRANGE_W-1:0] addend(segment_t seg, int lane);
    return (seg.slot_valid[lane] && seg.lps[lane])
        ? IRANGE_W'(seg.range[lane] - (seg.range_next[lane] >> seg.shift[lane])) : '0;
  endfunction

  // shifts that follow each addend: a slot's own shift and everything after it, or for a run
  // everything after it
  function automatic positions_t positions(segment_t seg);
    positions_t result;
    result[SEG_RUNS-1] = '0;
    for (int lane = SEG_SLOTS - 1; lane >= 0; lane--) begin
      result[lane] = result[lane+1] + SHIFT_W'(seg.run_length[lane+1]);
      if (seg.slot_valid[lane]) begin
        result[lane] = result[lane] + SHIFT_W'(seg.shift[lane])
            + (seg.flush[lane] ? SHIFT_W'(FLUSH_SHIFT) : '0);
      end
    end
    return result;
  endfunction

  function automatic logic [SHIFT_W-1:0] total_shift(segment_t seg);
    positions_t position;
    position = positions(seg);
    return position[0] + SHIFT_W'(seg.run_length[0]);
  endfunction

  // the adds of a segment in stream order: run 0, slot 0, run 1, ... and run 4
  localparam int unsigned ADDS = SEG_SLOTS + SEG_RUNS * SEG_BYPASS;

  typedef struct packed {
    logic [ADDS-1:0]               active;
    logic [ADDS-1:0][IRANGE_W-1:0] value;
    logic [ADDS-1:0][SHIFT_W-1:0]  place;
    logic [ADDS-1:0][SHIFT_W-1:0]  landing;
    logic [SHIFT_W-1:0]            shifts;
  } adds_t;

  // A regular bin adds range - rLPS before its shifts, a bypass bin adds its value after its
  // one shift. Place is where the low update puts each value, landing is the number of shifts
  // after the add, counted bin by bin from the end of the segment.
  function automatic adds_t segment_adds(segment_t seg);
    adds_t      result;
    positions_t position;
    int         step;
    position = positions(seg);
    step     = 0;
    for (int run = 0; run < SEG_RUNS; run++) begin
      if (run > 0) begin
        result.active[step] = seg.slot_valid[run-1];
        result.place[step]  = position[run-1];
        result.value[step]  = addend(seg, run - 1);
        step++;
      end
      for (int bin = SEG_BYPASS - 1; bin >= 0; bin--) begin
        result.active[step] = bin < 32'(seg.run_length[run]);
        result.place[step]  = position[run] + SHIFT_W'(bin);
        result.value[step]  = seg.run_bins[run][bin] ? run_range(seg, run) : '0;
        step++;
      end
    end
    result.shifts = '0;
    for (int run = SEG_RUNS - 1; run >= 0; run--) begin
      for (int bin = 0; bin < SEG_BYPASS; bin++) begin
        step                 = run * (SEG_BYPASS + 1) + SEG_BYPASS - 1 - bin;
        result.landing[step] = result.shifts;
        if (result.active[step]) begin
          result.shifts = result.shifts + 1'b1;
        end
      end
      if (run > 0) begin
        step = run * (SEG_BYPASS + 1) - 1;
        if (result.active[step]) begin
          result.shifts = result.shifts + SHIFT_W'(seg.shift[run-1])
              + (seg.flush[run-1] ? SHIFT_W'(FLUSH_SHIFT) : '0);
        end
        result.landing[step] = result.shifts;
      end
    end
    return result;
  endfunction

  // addends, run values and positions of a segment
  function automatic terms_t spec_terms(segment_t seg);
    terms_t result;
    result           = '0;
    result.kind      = seg.kind;
    result.shift     = total_shift(seg);
    result.mb_end    = seg.mb_end;
    result.stop      = seg.stop;
    result.bin_total = seg.bin_total;
    result.slice     = seg.slice;
    result.position  = positions(seg);
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      result.addend[lane] = addend(seg, lane);
    end
    for (int run = 0; run < SEG_RUNS; run++) begin
      result.run_value[run] = run_value(seg, run);
    end
    return result;
  endfunction

  // the carry-save tree of the reduce stage: nine terms, seven levels of three to two
  localparam int unsigned TREE_TERMS = SEG_SLOTS + SEG_RUNS;
  localparam int unsigned TREE_LEVELS = 7;

  typedef struct packed {
    logic [TREE_LEVELS-2:0][1:0][WIDE_W-1:0] level;
    logic [1:0][WIDE_W-1:0]                  pair;
  } tree_t;

  function automatic logic [1:0][WIDE_W-1:0] compress(wide_t first, wide_t second, wide_t third);
    logic [1:0][WIDE_W-1:0] result;
    result[0] = first ^ second ^ third;
    result[1] = WIDE_W'({(first & second) | (first & third) | (second & third), 1'b0});
    return result;
  endfunction

  function automatic tree_t reduce_tree(wide_t [TREE_TERMS-1:0] term);
    tree_t result;
    result.level[0] = compress(term[0], term[1], term[2]);
    result.level[1] = compress(term[3], term[4], term[5]);
    result.level[2] = compress(term[6], term[7], term[8]);
    result.level[3] = compress(result.level[0][0], result.level[0][1], result.level[1][0]);
    result.level[4] = compress(result.level[1][1], result.level[2][0], result.level[2][1]);
    result.level[5] = compress(result.level[3][0], result.level[3][1], result.level[4][0]);
    result.pair     = compress(result.level[5][0], result.level[5][1], result.level[4][1]);
    return result;
  endfunction

endpackage
