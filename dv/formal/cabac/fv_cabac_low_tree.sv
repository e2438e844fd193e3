// The carry-save tree of alr_cabac_low, with a tenth word added to its pair as the low update
// does, against the sum of all ten words, added column by column with a carry. The columns are
// stepped one a cycle, so that k-induction sees one column at a time.
module fv_cabac_low_tree
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_low_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input wide_t [TREE_TERMS-1:0] i_terms,
    input wide_t                  i_low
);

  localparam int unsigned COLUMN_W = $clog2(WIDE_W + 1);

  // terms and low chosen once
  wide_t [TREE_TERMS-1:0] terms_r;
  wide_t                  low_r;

  logic  [  COLUMN_W-1:0] column_r;
  logic  [           3:0] plain_carry_r;
  logic                   pair_carry_r;

  tree_t                  tree;
  wide_t                  pair_sum;
  wide_t                  pair_carries;
  wide_t                  total;
  wide_t                  total_carries;
  logic  [           4:0] column_total;
  logic  [           3:0] held_carries;

  assign tree          = reduce_tree(terms_r);
  assign pair_sum      = tree.pair[0] + tree.pair[1];
  assign pair_carries  = pair_sum ^ tree.pair[0] ^ tree.pair[1];
  assign total         = low_r + pair_sum;
  assign total_carries = total ^ low_r ^ pair_sum;

  // the bits of column k, and every carry of the tree that enters it
  always_comb begin
    column_total = '0;
    for (int term = 0; term < TREE_TERMS; term++) begin
      column_total = column_total + 5'(terms_r[term][column_r]);
    end
    column_total = column_total + 5'(low_r[column_r]) + 5'(plain_carry_r);
    held_carries = 4'(pair_carry_r) + 4'(tree.pair[1][column_r]) + 4'(total_carries[column_r]);
    for (int level = 0; level < TREE_LEVELS - 1; level++) begin
      held_carries = held_carries + 4'(tree.level[level][1][column_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    terms_r <= terms_r;
    low_r   <= low_r;
    if (!i_rst_n) begin
      terms_r       <= i_terms;
      low_r         <= i_low;
      column_r      <= '0;
      plain_carry_r <= '0;
      pair_carry_r  <= 1'b0;
    end else if (32'(column_r) < WIDE_W) begin
      column_r <= column_r + 1'b1;
      plain_carry_r <= 4'(column_total >> 1);
      pair_carry_r <= (tree.pair[0][column_r] & tree.pair[1][column_r])
          | (tree.pair[0][column_r] & pair_carry_r) | (tree.pair[1][column_r] & pair_carry_r);
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !first_r);
  end

  always_comb begin
    if (!first_r) begin
      assert (32'(column_r) <= WIDE_W);
      assert (plain_carry_r <= 4'd9);
      if (32'(column_r) < WIDE_W) begin
        assert (pair_carry_r == pair_carries[column_r]);
        assert (plain_carry_r == held_carries);
        assert (total[column_r] == column_total[0]);
      end
    end
  end
`endif

endmodule
