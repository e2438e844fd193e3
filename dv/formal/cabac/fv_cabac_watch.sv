// Follows the output of one coder: the bit of the stream at a chosen place, the bytes and bins
// of the slice, and the bits of a chosen macroblock.
module fv_cabac_watch
  import alr_pkg::*;
#(
    parameter int unsigned BITS_W = 8,
    parameter int unsigned MB_W   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [BITS_W-1:0] i_position,
    input logic [  MB_W-1:0] i_mb_pick,

    input logic      i_out_valid,
    input logic      i_out_ready,
    input out_item_t i_out_item,

    input logic     i_bits_valid,
    input mb_bits_t i_bits,

    output logic              o_seen,
    output logic              o_bit,
    output logic [BITS_W-1:0] o_stream_bits,
    output logic              o_ended,
    output logic [      31:0] o_bins,
    output logic [  MB_W-1:0] o_mbs,
    output logic              o_picked,
    output mb_bits_t          o_pick_bits
);

  logic              take;
  logic              data;
  logic [BITS_W-1:0] offset;
  logic              item_bit;

  assign take   = i_out_valid && i_out_ready;
  assign data   = take && (i_out_item.kind inside {OUT_DATA, OUT_MB_MARK});
  assign offset = i_position - o_stream_bits;

  always_comb begin
    item_bit = 1'b0;
    if (offset < BITS_W'(8)) begin
      item_bit = i_out_item.data[0][7-32'(offset)];
    end else if (offset < BITS_W'(16)) begin
      item_bit = i_out_item.data[1][15-32'(offset)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seen        <= 1'b0;
      o_stream_bits <= '0;
      o_ended       <= 1'b0;
      o_mbs         <= '0;
      o_picked      <= 1'b0;
    end else begin
      if (data) begin
        o_stream_bits <= o_stream_bits + BITS_W'(8 * i_out_item.count);
        if ((i_position >= o_stream_bits) && (offset < BITS_W'(8 * i_out_item.count))) begin
          o_seen <= 1'b1;
          o_bit  <= item_bit;
        end
      end
      if (take && (i_out_item.kind == OUT_SLICE_END)) begin
        o_ended <= 1'b1;
        o_bins  <= i_out_item.bin_count;
      end
      if (i_bits_valid) begin
        o_mbs <= o_mbs + 1'b1;
        if (o_mbs == i_mb_pick) begin
          o_picked    <= 1'b1;
          o_pick_bits <= i_bits;
        end
      end
    end
  end

endmodule
