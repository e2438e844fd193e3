module fv_onebin_lps
  import fv_onebin_pkg::*;
(
    input  logic [STATE_W-1:0]              i_state,
    output logic [        3:0][        7:0] o_range_lps,
    output logic [        3:0][RANGE_W-1:0] o_range_lps_norm,
    output logic [        3:0][SHIFT_W-1:0] o_lps_shift,
    output logic [STATE_W-1:0]              o_next_lps
);

  fv_onebin_lps_rom u_rom (
      .i_state    (i_state),
      .o_range_lps(o_range_lps),
      .o_next_lps (o_next_lps)
  );

  // shift that brings each candidate to 256..510, found ahead of the range stage
  always_comb begin
    for (int quarter = 0; quarter < 4; quarter++) begin
      o_lps_shift[quarter] = 3'd7;
      for (int shift = 7; shift >= 1; shift--) begin
        if (o_range_lps[quarter][8-shift]) begin
          o_lps_shift[quarter] = SHIFT_W'(shift);
        end
      end
      o_range_lps_norm[quarter] = RANGE_W'({1'b0, o_range_lps[quarter]} << o_lps_shift[quarter]);
    end
  end

endmodule
