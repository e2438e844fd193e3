module fv_onebin_arith_proof
  import alr_pkg::*;
  import fv_onebin_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_flush,
    input logic                      i_op_valid,
    input logic        [        2:0] i_kind,
    input logic                      i_bin,
    input logic                      i_lps,
    input logic        [STATE_W-1:0] i_state,
    input logic                      i_mb_last,
    input slice_info_t               i_slice
);

  arith_op_t                            op;
  logic      [        3:0][        7:0] range_lps;
  logic      [        3:0][RANGE_W-1:0] range_lps_norm;
  logic      [        3:0][SHIFT_W-1:0] lps_shift;
  logic      [STATE_W-1:0]              next_lps;
  logic                                 desc_valid;
  desc_t                                desc;
  logic                                 bits_valid;
  mb_bits_t                             bits;
  logic      [        1:0]              in_flight;

  // every step kind, in any order, with candidates from the real table
  always_comb begin
    assume (i_kind <= 3'(OP_END));
  end

  fv_onebin_lps u_lps (
      .i_state         (i_state),
      .o_range_lps     (range_lps),
      .o_range_lps_norm(range_lps_norm),
      .o_lps_shift     (lps_shift),
      .o_next_lps      (next_lps)
  );

  assign op.range_lps      = range_lps;
  assign op.range_lps_norm = range_lps_norm;
  assign op.lps_shift      = lps_shift;

  assign op.kind           = op_kind_e'(i_kind);
  assign op.bin            = i_bin;
  assign op.lps            = i_lps;
  assign op.mb_last        = i_mb_last;
  assign op.slice          = i_slice;

  fv_onebin_arith u_arith (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_op_valid  (i_op_valid),
      .i_op        (op),
      .o_desc_valid(desc_valid),
      .o_desc      (desc),
      .o_bits_valid(bits_valid),
      .o_bits      (bits),
      .o_in_flight (in_flight)
  );

endmodule
