// A run of bypass bins coded one bin at a time from a low of zero equals the range times the
// bins, the product that the low update forms.
module fv_cabac_low_run
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_low_pkg::*;
(
    input logic                    i_clk,
    input logic [    IRANGE_W-1:0] i_range,
    input logic [SEG_BYPASS_W-1:0] i_length,
    input logic [  SEG_BYPASS-1:0] i_bins
);

  segment_t seg;

  // every run uses the same two functions, so run 0 stands for all of them
  always_comb begin
    seg               = '0;
    seg.lead_range    = i_range;
    seg.run_length[0] = i_length;
    seg.run_bins[0]   = i_bins;
  end

`ifdef FORMAL
  always_comb begin
    assume ((i_range >= IRANGE_W'(256)) && (i_range <= IRANGE_W'(510)));
    assume (32'(i_length) <= SEG_BYPASS);
    assume ((i_bins >> i_length) == '0);
    assert (run_value(seg, 0) == run_serial(seg, 0, i_length));
  end
`endif

endmodule
