module fv_onebin_pack
  import alr_pkg::*;
  import fv_onebin_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic  i_desc_valid,
    output logic  o_desc_pop,
    input  desc_t i_desc,

    input  logic      i_out_ready,
    output logic      o_out_valid,
    output out_item_t o_out_item,

    output logic o_busy
);

  localparam int unsigned COUNT_W = $clog2(CHUNK_BITS + 1);
  localparam int unsigned MERGED_W = CHUNK_BITS + 7;

  logic                     started_r;
  logic                     started_nxt;
  logic [OUTSTANDING_W-1:0] run_left_r;
  logic [OUTSTANDING_W-1:0] run_left_nxt;
  logic [              6:0] acc_r;
  logic [              6:0] acc_nxt;
  logic [              2:0] acc_length_r;
  logic [              2:0] acc_length_nxt;

  logic                     step;
  logic                     lead;
  logic [OUTSTANDING_W-1:0] run;
  logic [OUTSTANDING_W+1:0] total;
  logic                     fits;
  logic                     run_fills;
  logic [      COUNT_W-1:0] run_take;
  logic [              2:0] tail_take;
  logic [      COUNT_W-1:0] chunk_length;
  logic [   CHUNK_BITS-1:0] lead_field;
  logic [   CHUNK_BITS-1:0] run_field;
  logic [   CHUNK_BITS-1:0] tail_field;
  logic [   CHUNK_BITS-1:0] chunk;
  logic [     MERGED_W-1:0] merged;
  logic [        COUNT_W:0] merged_length;

  assign step = i_desc_valid && i_out_ready;

  // bits taken from the descriptor in this cycle
  always_comb begin
    lead = i_desc.lead_valid && !started_r;
    run = started_r ? run_left_r : i_desc.run_length;
    total = (OUTSTANDING_W + 2)'(lead) + (OUTSTANDING_W + 2)'(run)
        + (OUTSTANDING_W + 2)'(i_desc.tail_length);
    fits = total <= (OUTSTANDING_W + 2)'(CHUNK_BITS);
    run_fills = (OUTSTANDING_W + 1)'(run) + (OUTSTANDING_W + 1)'(lead) >= (OUTSTANDING_W + 1)'(CHUNK_BITS);

    if (fits) begin
      run_take  = COUNT_W'(run);
      tail_take = i_desc.tail_length;
    end else if (run_fills) begin
      run_take  = COUNT_W'(CHUNK_BITS) - COUNT_W'(lead);
      tail_take = '0;
    end else begin
      run_take  = COUNT_W'(run);
      tail_take = '0;
    end
    chunk_length = COUNT_W'(lead) + run_take + COUNT_W'(tail_take);

    lead_field = lead ? {i_desc.lead_bit, {(CHUNK_BITS - 1) {1'b0}}} : '0;
    run_field = i_desc.lead_bit ? '0 : (~({CHUNK_BITS{1'b1}} >> run_take) >> lead);
    tail_field = (({i_desc.tail, {(CHUNK_BITS - TAIL_MAX) {1'b0}}} & ~({CHUNK_BITS{1'b1}} >> tail_take))
        >> (COUNT_W'(lead) + run_take));
    chunk = lead_field | run_field | tail_field;

    started_nxt = started_r;
    run_left_nxt = run_left_r;
    if (step && (i_desc.kind == DESC_BITS)) begin
      started_nxt  = !fits;
      run_left_nxt = run - OUTSTANDING_W'(run_take);
    end
  end

  // bit accumulator, oldest bit at the top
  always_comb begin
    merged           = {acc_r, {CHUNK_BITS{1'b0}}} | ({chunk, 7'b0} >> acc_length_r);
    merged_length    = (COUNT_W + 1)'(acc_length_r) + (COUNT_W + 1)'(chunk_length);

    acc_nxt          = acc_r;
    acc_length_nxt   = acc_length_r;
    o_out_valid      = 1'b0;
    o_out_item       = '0;
    o_out_item.kind  = OUT_DATA;
    o_out_item.slice = i_desc.slice;
    o_desc_pop       = 1'b0;

    if (step) begin
      unique case (i_desc.kind)
        DESC_START: begin
          o_out_valid     = 1'b1;
          o_out_item.kind = OUT_SLICE_START;
          o_desc_pop      = 1'b1;
        end
        DESC_END: begin
          o_out_valid = 1'b1;
          if (acc_length_r != '0) begin
            o_out_item.count   = 2'd1;
            o_out_item.data[0] = {acc_r, 1'b0};
            acc_nxt            = '0;
            acc_length_nxt     = '0;
          end else begin
            o_out_item.kind      = OUT_SLICE_END;
            o_out_item.bin_count = 32'(i_desc.run_length);
            o_desc_pop           = 1'b1;
          end
        end
        default: begin
          o_desc_pop = fits;
          if (merged_length >= (COUNT_W + 1)'(16)) begin
            o_out_valid        = 1'b1;
            o_out_item.count   = 2'd2;
            o_out_item.data[0] = merged[MERGED_W-1-:8];
            o_out_item.data[1] = merged[MERGED_W-9-:8];
            acc_nxt            = merged[6:0];
            acc_length_nxt     = 3'(merged_length - (COUNT_W + 1)'(16));
          end else if (merged_length >= (COUNT_W + 1)'(8)) begin
            o_out_valid        = 1'b1;
            o_out_item.count   = 2'd1;
            o_out_item.data[0] = merged[MERGED_W-1-:8];
            acc_nxt            = merged[MERGED_W-9-:7];
            acc_length_nxt     = 3'(merged_length - (COUNT_W + 1)'(8));
          end else begin
            acc_nxt        = merged[MERGED_W-1-:7];
            acc_length_nxt = 3'(merged_length);
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      started_r    <= 1'b0;
      run_left_r   <= '0;
      acc_r        <= '0;
      acc_length_r <= '0;
    end else begin
      started_r    <= started_nxt;
      run_left_r   <= run_left_nxt;
      acc_r        <= acc_nxt;
      acc_length_r <= acc_length_nxt;
    end
  end

  assign o_busy = started_r;

`ifndef SYNTHESIS
  a_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    step && (i_desc.kind == DESC_START) |-> acc_length_r == '0)
  else $error("slice start with %0d bits pending", acc_length_r);

  a_acc_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (acc_r & (7'h7f >> acc_length_r)) == '0)
  else $error("accumulator holds bits beyond its length");

  a_tail_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_desc_valid && (i_desc.kind == DESC_BITS) |-> 32'(i_desc.tail_length) <= TAIL_MAX)
  else $error("descriptor tail of %0d bits", i_desc.tail_length);
`endif

endmodule
