// The low update against its addends, stage by stage. The terms formed from the incoming segment
// must be its addends, run values and positions, the reduce stage must be the tree that
// fv_cabac_low_tree proves, and every later stage must hold low shifted by the segment plus the
// carry-save pair. A segment without addends that is passed on from the reduce stage must have
// the chunk of the segment in front of it followed by its own.
module fv_cabac_low
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_low_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    input logic     i_seg_valid,
    input segment_t i_seg
);

  logic                    chunk_valid;
  logic      [CHUNK_W-1:0] chunk;
  seg_info_t               info;
  logic      [  LOW_W-1:0] low;
  logic      [        2:0] in_flight;
  wide_t                   ref_join;
  logic                    join_match;

  // the segment beside each stage
  segment_t                reduce_seg_r;
  segment_t                chunk_seg_r;

  // The expected terms are formed from the same input as the design's, so that equal logic is
  // merged before the solver runs. A copy formed from a register of the segment leaves two
  // multipliers that the solver cannot match in minutes.
  terms_t                  spec_terms_now;

  // low, stepped when the segment updates low
  logic      [  LOW_W-1:0] ref_low_r;
  wide_t                   ref_wide;
  wide_t                   ref_chunk_r;

  logic                    terms_match;
  logic                    tree_match;
  logic                    reduce_match;
  logic                    chunk_match;

  alr_cabac_low u_low (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_restore    (1'b0),
      .i_restore_low('0),
      .i_seg_valid  (i_seg_valid),
      .i_seg        (i_seg),
      .o_chunk_valid(chunk_valid),
      .o_chunk      (chunk),
      .o_info       (info),
      .o_pcm        (),
      .o_low        (low),
      .o_in_flight  (in_flight)
  );

  function automatic logic info_match(seg_info_t seg_info, segment_t seg);
    return legal(seg) && (seg_info.kind == seg.kind) && (seg_info.shift == total_shift(seg)) &&
        (seg_info.stop == seg.stop) && (seg_info.mb_end == seg.mb_end);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_seg_valid) begin
      reduce_seg_r <= i_seg;
    end
    if (u_low.reduce_valid_r) begin
      chunk_seg_r <= reduce_seg_r;
    end
  end

  assign ref_wide = (wide_t'(ref_low_r) << total_shift(reduce_seg_r)) + u_low.sum_r + u_low.carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ref_low_r <= '0;
    end else if (u_low.reduce_valid_r) begin
      ref_low_r <= (reduce_seg_r.kind == SEG_START) ? '0 : ref_wide[LOW_W-1:0];
    end
    if (u_low.reduce_valid_r) begin
      ref_chunk_r <= ref_wide;
    end
  end

  // the reduce stage is the tree of fv_cabac_low_tree
  always_comb begin
    tree_t tree;
    tree       = reduce_tree(u_low.term);
    tree_match = (u_low.sum_nxt == tree.pair[0]) && (u_low.carry_nxt == tree.pair[1]);
  end

  // every stage register against the model of its own segment
  always_comb begin
    spec_terms_now = spec_terms(i_seg);
    terms_match    = 1'b1;
    if (i_seg_valid) begin
      terms_match &= u_low.terms_nxt == spec_terms_now;
      terms_match &= 32'(u_low.terms_nxt.shift) <= SHIFT_MAX;
      terms_match &= info_match(
          '{
              kind: u_low.terms_nxt.kind,
              shift: u_low.terms_nxt.shift,
              mb_end: u_low.terms_nxt.mb_end,
              stop: u_low.terms_nxt.stop,
              bin_total: u_low.terms_nxt.bin_total,
              slice: u_low.terms_nxt.slice
          },
          i_seg
      );
    end

    reduce_match = !u_low.reduce_valid_r || info_match(u_low.reduce_info_r, reduce_seg_r);

    chunk_match  = 1'b1;
    if (chunk_valid && !u_low.join_now) begin
      chunk_match &= info_match(info, chunk_seg_r);
      chunk_match &= chunk == ref_chunk_r[WIDE_W-1:LOW_W];
      chunk_match &= low == ref_low_r;
    end
  end

  // a joined segment has no LPS and no bypass bin of value 1, and follows a chunk inside its
  // macroblock
  always_comb begin
    logic [SHIFT_W-1:0] ahead_shift;
    ahead_shift = u_low.chunk_valid_r ? total_shift(chunk_seg_r) : '0;
    ref_join = ((u_low.chunk_valid_r ? wide_t'(ref_chunk_r[WIDE_W-1:LOW_W]) : '0)
        << (32'(total_shift(reduce_seg_r)) + LOW_W)) + ref_wide;
    join_match = 1'b1;
    if (u_low.join_now) begin
      join_match &= chunk_valid && u_low.reduce_valid_r;
      join_match &= (reduce_seg_r.kind == SEG_BINS)
          && ((reduce_seg_r.slot_valid & reduce_seg_r.lps) == '0) && (reduce_seg_r.run_bins == '0);
      join_match &= !u_low.chunk_valid_r || ((chunk_seg_r.kind == SEG_BINS) && !chunk_seg_r.stop
          && !chunk_seg_r.mb_end);
      join_match &= 32'(ahead_shift) + 32'(total_shift(reduce_seg_r)) <= SHIFT_MAX;
      join_match &= (info.kind == SEG_BINS) && !info.stop && (info.mb_end == reduce_seg_r.mb_end);
      join_match &= info.shift == ahead_shift + total_shift(reduce_seg_r);
      join_match &= chunk == ref_join[WIDE_W-1:LOW_W];
      join_match &= low == ref_join[LOW_W-1:0];
      join_match &= low == ref_wide[LOW_W-1:0];
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    if (i_seg_valid) begin
      assume (legal(i_seg));
    end
  end

  always_comb begin
    if (!first_r) begin
      assert (terms_match);
      assert (tree_match);
      assert (reduce_match);
      assert (u_low.low_r == ref_low_r);
      assert (chunk_match);
      assert (join_match);
    end
  end
`endif

endmodule
