// Every add of a segment lands on the bit where the low update places it: the shifts after it,
// counted bin by bin from the end of the segment, equal its position, and all shifts together
// equal the total shift of the segment.
module fv_cabac_low_place
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_low_pkg::*;
(
    input logic     i_clk,
    input segment_t i_seg
);

  adds_t adds;

  assign adds = segment_adds(i_seg);

`ifdef FORMAL
  always_comb begin
    assume (legal(i_seg));
    assume (i_seg.kind == SEG_BINS);
    assert (adds.shifts == total_shift(i_seg));
    for (int step = 0; step < ADDS; step++) begin
      if (adds.active[step]) begin
        assert (adds.landing[step] == adds.place[step]);
      end
    end
  end
`endif

endmodule
