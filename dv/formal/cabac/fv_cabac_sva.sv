// Concurrent twins of the packer and run-product proofs, bound into the coder of the cabac
// testbench.

module fv_cabac_pack_sva
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_flush,
    input logic      i_restore,
    input logic      i_desc_valid,
    input logic      i_desc_pop,
    input desc_t     i_desc,
    input logic      i_out_ready,
    input logic      i_out_valid,
    input out_item_t i_out_item,
    input logic      i_saved
);

`ifndef SYNTHESIS
  // Every bit of the descriptors, with the 0s in front of an aligned one, is queued as the
  // descriptor reaches the packer, and every byte given must take the bits at the head of the
  // queue. An abort returns the queue to its state at the last mark.
  bit   stream[$];
  bit   saved_stream[$];
  logic entered_r;
  logic byte_fault_r;
  logic end_fault_r;

  always @(posedge i_clk) begin
    logic [7:0] expected;
    byte_fault_r <= 1'b0;
    end_fault_r  <= 1'b0;
    if (!i_rst_n || i_flush) begin
      stream.delete();
      saved_stream.delete();
      entered_r <= 1'b0;
    end else if (i_restore) begin
      stream = saved_stream;
    end else begin
      if (i_desc_valid && (i_desc.kind == DESC_BITS) && !entered_r) begin
        if (i_desc.align) begin
          while (stream.size() % 8 != 0) begin
            stream.push_back(1'b0);
          end
        end
        if (i_desc.lead_valid) begin
          stream.push_back(i_desc.lead_bit);
        end
        for (longint index = 0; index < longint'(i_desc.run_length); index++) begin
          stream.push_back(!i_desc.lead_bit);
        end
        for (int index = 0; index < int'(i_desc.tail_length); index++) begin
          stream.push_back(i_desc.tail[TAIL_W-1-index]);
        end
      end
      if (i_desc_valid && i_out_ready && i_desc_pop) begin
        entered_r <= 1'b0;
      end else if (i_desc_valid && (i_desc.kind == DESC_BITS)) begin
        entered_r <= 1'b1;
      end
      if (i_out_valid && i_out_ready) begin
        if (i_out_item.kind inside {OUT_DATA, OUT_MB_MARK}) begin
          for (int index = 0; index < int'(i_out_item.count); index++) begin
            for (int bit_index = 7; bit_index >= 0; bit_index--) begin
              expected[bit_index] = (stream.size() != 0) ? stream.pop_front() : 1'b0;
            end
            if (expected != i_out_item.data[index]) begin
              byte_fault_r <= 1'b1;
            end
          end
        end
        if ((i_out_item.kind == OUT_SLICE_END) && (stream.size() != 0)) begin
          end_fault_r <= 1'b1;
        end
      end
      if (i_saved) begin
        saved_stream = stream;
      end
    end
  end

  a_pack_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !byte_fault_r)
  else $error("packer byte differs from the bits of its descriptors");

  a_pack_slice_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !end_fault_r)
  else $error("slice ends with descriptor bits not yet given");
`endif

endmodule

module fv_cabac_low_sva
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_low_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_drop,
    input logic     i_terms_valid,
    input terms_t   i_terms,
    input segment_t i_seg
);

`ifndef SYNTHESIS
  adds_t adds;
  logic  products_ok;

  // each run term of a segment against the adds of the run's bins
  always_comb begin
    wide_t partial_sum;
    adds        = segment_adds(i_seg);
    products_ok = 1'b1;
    for (int run = 0; run < SEG_RUNS; run++) begin
      partial_sum = '0;
      for (int bin = 0; bin < SEG_BYPASS; bin++) begin
        if (adds.active[run*(SEG_BYPASS+1)+bin]) begin
          partial_sum = partial_sum + (wide_t'(adds.value[run*(SEG_BYPASS+1)+bin])
                                       << adds.place[run*(SEG_BYPASS+1)+bin]);
        end
      end
      products_ok &= (wide_t'(i_terms.run_value[run]) << i_terms.position[run]) == partial_sum;
    end
  end

  a_run_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_drop)
    i_terms_valid && (i_terms.kind == SEG_BINS) |-> products_ok)
  else $error("run term differs from the sum of the partial products of its bins");
`endif

endmodule

bind alr_cabac_pack fv_cabac_pack_sva u_pack_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_restore   (i_restore),
    .i_desc_valid(i_desc_valid),
    .i_desc_pop  (o_desc_pop),
    .i_desc      (i_desc),
    .i_out_ready (i_out_ready),
    .i_out_valid (o_out_valid),
    .i_out_item  (o_out_item),
    .i_saved     (saved)
);

bind alr_cabac_low fv_cabac_low_sva u_low_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_drop       (drop),
    .i_terms_valid(i_seg_valid),
    .i_terms      (terms_nxt),
    .i_seg        (i_seg)
);
