// A run of bypass bins is placed by the low update as its product, range times bins. The
// product equals the sum of its partial products, the range moved up by the index of every bin
// of value 1, and each partial product is the add of that bin in the bin-serial update, placed
// at the run's position plus the bin's index. At every place that a run can take, the sum of the
// partial products moved up by that place, as the reduce stage moves a run's term, equals the
// sum of the partial products each moved up by it.
module fv_cabac_low_product
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_low_pkg::*;
(
    input logic                    i_clk,
    input segment_t                i_seg,
    input logic     [IRANGE_W-1:0] i_range,
    input logic     [  SEG_BYPASS-1:0] i_bins
);

  segment_t                 run_seg;
  logic     [PRODUCT_W-1:0] partial_sum;
  logic     [SHIFT_MAX:0]  placed;
  positions_t               position;
  adds_t                    adds;

  // every run uses the same product, so run 0 stands for all of them
  always_comb begin
    run_seg             = '0;
    run_seg.lead_range  = i_range;
    run_seg.run_bins[0] = i_bins;
    partial_sum         = '0;
    for (int bin = 0; bin < SEG_BYPASS; bin++) begin
      if (i_bins[bin]) begin
        partial_sum = partial_sum + (PRODUCT_W'(i_range) << bin);
      end
    end
  end

  assign position = positions(i_seg);
  assign adds     = segment_adds(i_seg);

`ifdef FORMAL
  always_comb begin
    assume ((i_range >= IRANGE_W'(256)) && (i_range <= IRANGE_W'(510)));
    assert (run_value(run_seg, 0) == partial_sum);
    assert (&placed);
  end

  // the run's term against the adds of its bins, each moved up by its own place
  always_comb begin
    for (int place = 0; place <= SHIFT_MAX; place++) begin
      logic [WIDE_W-1:0] placed_sum;
      placed_sum = '0;
      for (int bin = 0; bin < SEG_BYPASS; bin++) begin
        if (i_bins[bin]) begin
          placed_sum = placed_sum + (WIDE_W'(i_range) << (place + bin));
        end
      end
      placed[place] = (WIDE_W'(partial_sum) << place) == placed_sum;
    end
  end

  // the adds of run r are steps 9r to 9r + 7, with bin 7 first
  always_comb begin
    assume (legal(i_seg));
    assume (i_seg.kind == SEG_BINS);
    for (int run = 0; run < SEG_RUNS; run++) begin
      for (int bin = 0; bin < SEG_BYPASS; bin++) begin
        if (adds.active[run*(SEG_BYPASS+1)+SEG_BYPASS-1-bin]) begin
          assert (adds.place[run*(SEG_BYPASS+1)+SEG_BYPASS-1-bin] == position[run] + SHIFT_W'(bin));
          assert (adds.value[run*(SEG_BYPASS+1)+SEG_BYPASS-1-bin]
                  == (i_seg.run_bins[run][bin] ? run_range(i_seg, run) : '0));
        end else begin
          assert (!i_seg.run_bins[run][bin]);
        end
      end
    end
  end
`endif

endmodule
