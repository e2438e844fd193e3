module tb_cabac_cover
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_desc_valid,
    input logic  i_desc_pop,
    input desc_t i_desc
);

  logic        carry;
  int unsigned run;

  // a resolved lead bit and the outstanding run behind it
  covergroup cg_cabac_carry;
    cp_carry: coverpoint carry {bins zero = {1'b0}; bins carry = {1'b1};}
    cp_run: coverpoint run {
      bins none = {0};
      bins one = {1};
      bins short_run = {[2 : 7]};
      bins medium_run = {[8 : 31]};
      bins long_run = {[32 : 255]};
      bins very_long_run = {[256 : $]};
    }
    x_carry_run: cross cp_carry, cp_run;
  endgroup

  cg_cabac_carry carry_cover = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_desc_valid && i_desc_pop && i_desc.kind == DESC_BITS && i_desc.lead_valid) begin
      carry = i_desc.lead_bit;
      run   = int'(i_desc.run_length);
      carry_cover.sample();
    end
  end

endmodule

bind alr_cabac_pack tb_cabac_cover u_cabac_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_desc_valid(i_desc_valid),
    .i_desc_pop  (o_desc_pop),
    .i_desc      (i_desc)
);
