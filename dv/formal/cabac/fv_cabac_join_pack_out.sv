// Stand-in for the packer in the output part of the join proof, read in place of the RTL file of
// the same module. It turns each descriptor into the items the packer gives for it (the slice
// start, a data item or a mark with zero to two bytes, the last mark and the slice end) and
// numbers them in their data, so that the order they leave alr_cabac in can be checked. The
// byte counts and the cycles it waits are left to the solver through i_choice, which alr_cabac
// does not connect. A descriptor of bits may also take more than one step, as a descriptor of
// more than 16 bits does in the packer. Each earlier step gives a data item of two bytes, and a
// slice has at most EXTRA_STEPS of them.
module alr_cabac_pack
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_restore,

    input  logic  i_desc_valid,
    output logic  o_desc_pop,
    input  desc_t i_desc,

    input  logic      i_out_ready,
    output logic      o_out_valid,
    output out_item_t o_out_item,

    output logic o_busy,

    input logic [3:0] i_choice
);

  localparam int unsigned EXTRA_STEPS = 4;

  logic            end_marked_r;
  logic      [7:0] number_r;
  logic      [2:0] extra_r;
  logic            more;
  logic            step;
  logic            stall;
  logic      [1:0] bytes;
  out_item_t       item;

  assign bytes = (i_choice[1:0] == 2'd3) ? 2'd2 : i_choice[1:0];
  assign stall = i_desc_valid && i_out_ready && i_choice[2];
  assign step  = i_desc_valid && i_out_ready && !i_choice[2];
  assign more  = i_choice[3] && (32'(extra_r) < EXTRA_STEPS) && (i_desc.kind == DESC_BITS);

  always_comb begin
    item         = '0;
    item.kind    = OUT_DATA;
    item.data[0] = number_r;
    item.data[1] = number_r;
    o_out_valid  = 1'b0;
    o_desc_pop   = 1'b0;
    if (step) begin
      unique case (i_desc.kind)
        DESC_START: begin
          item.kind   = OUT_SLICE_START;
          o_out_valid = 1'b1;
          o_desc_pop  = 1'b1;
        end
        DESC_END: begin
          o_out_valid = 1'b1;
          if (!end_marked_r) begin
            item.kind      = OUT_MB_MARK;
            item.count     = {1'b0, bytes[0]};
            item.bin_count = i_desc.mark_bins;
          end else begin
            item.kind      = OUT_SLICE_END;
            item.bin_count = 32'(i_desc.run_length);
            o_desc_pop     = 1'b1;
          end
        end
        default: begin
          o_desc_pop = 1'b1;
          item.count = bytes;
          if (more) begin
            o_desc_pop  = 1'b0;
            item.count  = 2'd2;
            o_out_valid = 1'b1;
          end else if (i_desc.mark) begin
            item.kind      = OUT_MB_MARK;
            item.bin_count = i_desc.mark_bins;
            o_out_valid    = 1'b1;
          end else begin
            o_out_valid = bytes != '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      end_marked_r <= 1'b0;
      number_r     <= '0;
      extra_r      <= '0;
    end else if (step) begin
      if (more) begin
        extra_r <= extra_r + 1'b1;
      end
      if (i_desc.kind == DESC_END) begin
        end_marked_r <= !end_marked_r;
      end
      if (o_out_valid) begin
        number_r <= number_r + 1'b1;
      end
    end
  end

  assign o_out_item = item;
  assign o_busy     = end_marked_r;

endmodule
