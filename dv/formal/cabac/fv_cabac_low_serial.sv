// The bin-serial update of low against the sum of low, the addends of the regular bins and the
// values of the bypass bins, each at the bit it reaches after the shifts that follow it. The
// serial update is carried out one bit of one add a cycle, column by column and within a column
// bin by bin, every add keeping its own carry, so that each k-induction step sees one full adder.
module fv_cabac_low_serial
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_low_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic     [LOW_W-1:0] i_low,
    input segment_t             i_seg
);

  localparam int unsigned COLUMN_W = $clog2(WIDE_W + 1);
  localparam int unsigned STEP_W = $clog2(ADDS + 1);

  // low and segment, chosen once
  logic     [   LOW_W-1:0] low_r;
  segment_t                seg_r;

  logic     [COLUMN_W-1:0] column_r;
  logic     [  STEP_W-1:0] step_r;
  logic     [    ADDS-1:0] add_carry_r;
  logic                    partial_r;
  logic     [         5:0] column_total_r;

  adds_t                   adds;
  logic     [ SHIFT_W-1:0] total;
  logic                    low_bit;
  logic                    next_low_bit;
  logic                    covered;
  logic                    value_bit;
  logic                    carry_bit;
  logic     [         6:0] held;

  function automatic logic bit_at(logic [WIDE_W-1:0] word, int index);
    return (index >= 0) && (index < WIDE_W) && word[index];
  endfunction

  assign adds = segment_adds(seg_r);
  assign total = total_shift(seg_r);
  assign low_bit = bit_at(WIDE_W'(low_r), 32'(column_r) - 32'(total));
  assign next_low_bit = bit_at(WIDE_W'(low_r), 32'(column_r) + 1 - 32'(total));

  // the add of this cycle
  assign covered = adds.active[step_r] && (column_r >= COLUMN_W'(adds.place[step_r]));
  assign value_bit = covered && bit_at(
      WIDE_W'(adds.value[step_r]), 32'(column_r) - 32'(adds.place[step_r])
  );
  assign carry_bit = add_carry_r[step_r];

  // carries of the adds done in this column count twice, the others once
  always_comb begin
    held = 7'(partial_r);
    for (int step = 0; step < ADDS; step++) begin
      held = held + ((step < 32'(step_r)) ? 7'(add_carry_r[step]) << 1 : 7'(add_carry_r[step]));
    end
  end

  always_ff @(posedge i_clk) begin
    low_r <= low_r;
    seg_r <= seg_r;
    if (!i_rst_n) begin
      low_r          <= i_low;
      seg_r          <= i_seg;
      column_r       <= '0;
      step_r         <= '0;
      add_carry_r    <= '0;
      partial_r      <= 1'b0;
      column_total_r <= '0;
    end else if (32'(column_r) < WIDE_W) begin
      if (32'(step_r) == ADDS) begin
        // next column, started by low and the carry of the plain sum
        column_r       <= column_r + 1'b1;
        step_r         <= '0;
        partial_r      <= next_low_bit;
        column_total_r <= 6'(column_total_r >> 1) + 6'(next_low_bit);
      end else begin
        step_r         <= step_r + 1'b1;
        column_total_r <= column_total_r + 6'(value_bit);
        if (covered) begin
          add_carry_r[step_r] <= (partial_r & value_bit) | (partial_r & carry_bit)
              | (value_bit & carry_bit);
          partial_r <= partial_r ^ value_bit ^ carry_bit;
        end else if (adds.active[step_r]) begin
          partial_r <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic     first_r = 1'b1;
  segment_t chosen;

  assign chosen = first_r ? i_seg : seg_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    assume (legal(chosen));
    assume (chosen.kind == SEG_BINS);
  end

  always_comb begin
    if (!first_r) begin
      assert (32'(column_r) <= WIDE_W);
      assert (32'(step_r) <= ADDS);
      assert (7'(column_total_r) == held);
      for (int step = 0; step < ADDS; step++) begin
        if (!adds.active[step] || (column_r < COLUMN_W'(adds.place[step]))
            || ((column_r == COLUMN_W'(adds.place[step])) && (step >= 32'(step_r)))) begin
          assert (!add_carry_r[step]);
        end
      end
      // an add still to come that does not reach this column means no earlier one did
      for (int step = 0; step < ADDS; step++) begin
        if ((step >= 32'(step_r)) && adds.active[step]
            && (column_r < COLUMN_W'(adds.place[step]))) begin
          assert (!partial_r);
        end
      end
      if ((32'(column_r) < WIDE_W) && (32'(step_r) == ADDS)) begin
        assert (partial_r == column_total_r[0]);
      end
    end
  end
`endif

endmodule
