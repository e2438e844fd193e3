// The bin-serial update of low against low shifted by the segment plus the addends at their
// positions. The bins of one segment are stepped one a cycle, so that k-induction sees one bin
// at a time. This proof has not closed: the induction step ran past five minutes.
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

  localparam int unsigned PIECES = SEG_RUNS + SEG_SLOTS;
  localparam int unsigned PIECE_W = $clog2(PIECES + 1);

  // segment and low, chosen once
  segment_t                       seg_r;
  logic        [       LOW_W-1:0] low_r;

  // Pieces in stream order: run 0, slot 0, run 1, ..., run 4. Even pieces are runs.
  logic        [     PIECE_W-1:0] piece_r;
  logic        [SEG_BYPASS_W-1:0] done_r;
  wide_t                          serial_r;
  wide_t                          start_r;
  logic        [   PRODUCT_W-1:0] run_r;
  wide_t                          placed_r;

  positions_t                     position;
  logic        [     SHIFT_W-1:0] total;
  logic                           in_run;
  int unsigned                    index;
  logic        [SEG_BYPASS_W-1:0] length;
  logic        [    IRANGE_W-1:0] range;
  logic        [     SHIFT_W-1:0] remaining;
  logic                           value;

  assign position = positions(seg_r);
  assign total = total_shift(seg_r);
  assign in_run = !piece_r[0];
  assign index = 32'(piece_r) / 2;
  assign length = in_run ? seg_r.run_length[index] : '0;
  assign range = in_run ? run_range(seg_r, index) : '0;
  assign value = seg_r.run_bins[index][32'(length)-32'(done_r)-1];

  // shifts from the start of the current piece to the end of the segment
  assign remaining = (32'(piece_r) >= PIECES) ? '0
      : in_run ? SHIFT_W'(length) + position[index] : position[index];

  // the sum of pieces before the given one, in the order piece_sum adds them
  function automatic wide_t placed(segment_t seg, logic [PIECE_W-1:0] pieces);
    positions_t at;
    wide_t      result;
    at     = positions(seg);
    result = (pieces > 0) ? wide_t'(run_serial(seg, 0, seg.run_length[0])) << at[0] : '0;
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      result = result +
          ((32'(pieces) > 2 * lane + 1) ? wide_t'(addend(seg, lane)) << at[lane] : '0);
      result = result + ((32'(pieces) > 2 * lane + 2) ? wide_t
                         '(run_serial(seg, lane + 1, seg.run_length[lane+1])) << at[lane+1] : '0);
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    seg_r <= seg_r;
    low_r <= low_r;
    if (!i_rst_n) begin
      seg_r <= i_seg;
      low_r <= i_low;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      piece_r  <= '0;
      done_r   <= '0;
      serial_r <= wide_t'(i_low);
      start_r  <= wide_t'(i_low);
      run_r    <= '0;
      placed_r <= '0;
    end else if (32'(piece_r) < PIECES) begin
      if (in_run && (done_r < length)) begin
        serial_r <= bypass_bin(serial_r, value, range);
        run_r    <= (run_r << 1) + (value ? PRODUCT_W'(range) : '0);
        done_r   <= done_r + 1'b1;
      end else if (in_run) begin
        placed_r <= placed_r + (wide_t'(run_r) << position[index]);
        start_r  <= serial_r;
        piece_r  <= piece_r + 1'b1;
        done_r   <= '0;
        run_r    <= '0;
      end else begin
        if (seg_r.slot_valid[index]) begin
          serial_r <= regular_bin(serial_r, seg_r, index);
          start_r  <= regular_bin(serial_r, seg_r, index);
        end
        placed_r <= placed_r + (wide_t'(addend(seg_r, index)) << position[index]);
        piece_r  <= piece_r + 1'b1;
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
      assert (32'(piece_r) <= PIECES);
      if (in_run) begin
        assert (done_r <= length);
        assert (run_r == run_serial(seg_r, index, done_r));
      end else begin
        assert ((done_r == '0) && (run_r == '0));
      end
      assert (placed_r == placed(seg_r, piece_r));
      assert ((start_r << remaining) == (wide_t'(low_r) << total) + placed_r);
      assert (serial_r == (start_r << done_r) + wide_t'(run_r));
      if (32'(piece_r) == PIECES) begin
        assert (serial_r == (wide_t'(low_r) << total) + placed(seg_r, PIECES));
      end
    end
  end
`endif

endmodule
