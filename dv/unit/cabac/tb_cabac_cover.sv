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

// Fill of the output hold. The pointers carry one bit above the RAM address, so their
// difference is WORDS exactly when every word is in use.
module tb_cabac_hold_cover #(
    parameter int unsigned WORDS = 2048
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic [$clog2(WORDS):0] i_write_addr,
    input logic [$clog2(WORDS):0] i_commit_addr,
    input logic [$clog2(WORDS):0] i_read_addr
);

  localparam int unsigned POINTER_W = $clog2(WORDS) + 1;

  logic        [POINTER_W-1:0] used;
  logic        [POINTER_W-1:0] committed;
  logic                        full;
  logic                        full_committed;
  logic                        full_open;
  logic                        full_committed_r = 1'b0;
  logic                        full_open_r = 1'b0;
  int unsigned                 most_used = 0;
  int unsigned                 full_committed_count = 0;
  int unsigned                 full_open_count = 0;

  assign used           = i_write_addr - i_read_addr;
  assign committed      = i_commit_addr - i_read_addr;
  assign full           = used == POINTER_W'(WORDS);
  assign full_committed = full && (i_commit_addr == i_write_addr);
  assign full_open      = full && (i_commit_addr != i_write_addr);

  // entries into each state, seen on the hold's own gated clock
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      full_committed_r <= 1'b0;
      full_open_r      <= 1'b0;
    end else begin
      if (32'(used) > most_used) most_used = 32'(used);
      if (full_committed && !full_committed_r) full_committed_count++;
      if (full_open && !full_open_r) full_open_count++;
      full_committed_r <= full_committed;
      full_open_r      <= full_open;
    end
  end

  c_hold_full_committed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) full_committed);

  c_hold_full_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) full_open);

endmodule

bind alr_cabac_hold tb_cabac_hold_cover #(
    .WORDS(WORDS)
) u_hold_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_write_addr (write_addr_r),
    .i_commit_addr(commit_addr_r),
    .i_read_addr  (read_addr_r)
);
