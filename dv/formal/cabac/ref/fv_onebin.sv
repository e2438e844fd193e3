module fv_onebin
  import alr_pkg::*;
  import fv_onebin_pkg::*;
#(
    parameter int unsigned REG_FIFO_DEPTH  = 8,
    parameter int unsigned BYP_FIFO_DEPTH  = 8,
    parameter int unsigned DESC_FIFO_DEPTH = 8,
    parameter int unsigned CONTEXTS        = CTX_COUNT,
    parameter bit          FREE_INIT       = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    output logic o_idle,
    output logic o_busy,

    input  logic                            i_reg_valid,
    output logic                            o_reg_ready,
    input  logic       [REG_LANE_CNT_W-1:0] i_reg_count,
    input  reg_entry_t [     REG_LANES-1:0] i_reg_entries,

    input  logic                      i_byp_valid,
    output logic                      o_byp_ready,
    input  logic [BYP_LANE_CNT_W-1:0] i_byp_count,
    input  logic [     BYP_LANES-1:0] i_byp_bins,

    output logic      o_out_valid,
    input  logic      i_out_ready,
    output out_item_t o_out_item,

    output logic     o_bits_valid,
    output mb_bits_t o_bits
);

  localparam int unsigned REG_GROUP_W = REG_LANE_CNT_W + REG_LANES * $bits(reg_entry_t);
  localparam int unsigned BYP_GROUP_W = BYP_LANE_CNT_W + BYP_LANES;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_FIFO_DEPTH + 1);
  localparam int unsigned OUT_FIFO_DEPTH = 2;

  // input groups
  logic                                      reg_head_valid;
  logic                                      reg_pop;
  logic       [          REG_LANE_CNT_W-1:0] reg_head_count;
  reg_entry_t [               REG_LANES-1:0] reg_head_entries;
  logic                                      byp_head_valid;
  logic                                      byp_pop;
  logic       [          BYP_LANE_CNT_W-1:0] byp_head_count;
  logic       [               BYP_LANES-1:0] byp_head_bins;

  // coder pipeline
  logic                                      credit_ok;
  logic                                      init_busy;
  logic                                      init_done;
  logic                                      seq_busy;
  logic                                      seq_op_valid;
  op_t                                       seq_op;
  logic                                      ctx_op_valid;
  arith_op_t                                 ctx_op;
  logic       [                         1:0] arith_in_flight;
  logic                                      desc_push;
  desc_t                                     desc_in;
  logic                                      desc_ready;
  logic                                      desc_valid;
  logic                                      desc_pop;
  desc_t                                     desc_head;
  logic       [            DESC_COUNT_W-1:0] desc_count;
  logic                                      pack_busy;
  logic                                      item_push;
  out_item_t                                 item;
  logic                                      out_fifo_ready;
  logic       [$clog2(OUT_FIFO_DEPTH+1)-1:0] out_count;
  logic       [$clog2(REG_FIFO_DEPTH+1)-1:0] reg_fifo_count;
  logic       [$clog2(BYP_FIFO_DEPTH+1)-1:0] byp_fifo_count;

  alr_fifo #(
      .WIDTH(REG_GROUP_W),
      .DEPTH(REG_FIFO_DEPTH)
  ) u_reg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_reg_valid),
      .o_ready(o_reg_ready),
      .i_data ({i_reg_count, i_reg_entries}),
      .o_valid(reg_head_valid),
      .i_ready(reg_pop),
      .o_data ({reg_head_count, reg_head_entries}),
      .o_count(reg_fifo_count)
  );

  alr_fifo #(
      .WIDTH(BYP_GROUP_W),
      .DEPTH(BYP_FIFO_DEPTH)
  ) u_byp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_byp_valid),
      .o_ready(o_byp_ready),
      .i_data ({i_byp_count, i_byp_bins}),
      .o_valid(byp_head_valid),
      .i_ready(byp_pop),
      .o_data ({byp_head_count, byp_head_bins}),
      .o_count(byp_fifo_count)
  );

  // every step in flight may leave one descriptor, so issue only with room for all of them
  assign credit_ok = 32'(desc_count) + 32'(seq_op_valid) + 32'(ctx_op_valid) + 32'(arith_in_flight)
      < DESC_FIFO_DEPTH;

  fv_onebin_seq u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_reg_valid  (reg_head_valid),
      .o_reg_pop    (reg_pop),
      .i_reg_count  (reg_head_count),
      .i_reg_entries(reg_head_entries),
      .i_byp_valid  (byp_head_valid),
      .o_byp_pop    (byp_pop),
      .i_byp_count  (byp_head_count),
      .i_byp_bins   (byp_head_bins),
      .i_credit_ok  (credit_ok),
      .i_init_done  (init_done),
      .o_op_valid   (seq_op_valid),
      .o_op         (seq_op),
      .o_busy       (seq_busy)
  );

  fv_onebin_ctx #(
      .CONTEXTS (CONTEXTS),
      .FREE_INIT(FREE_INIT)
  ) u_ctx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_op_valid (seq_op_valid),
      .i_op       (seq_op),
      .o_init_busy(init_busy),
      .o_init_done(init_done),
      .o_op_valid (ctx_op_valid),
      .o_op       (ctx_op)
  );

  fv_onebin_arith u_arith (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_op_valid  (ctx_op_valid),
      .i_op        (ctx_op),
      .o_desc_valid(desc_push),
      .o_desc      (desc_in),
      .o_bits_valid(o_bits_valid),
      .o_bits      (o_bits),
      .o_in_flight (arith_in_flight)
  );

  alr_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_FIFO_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(desc_push),
      .o_ready(desc_ready),
      .i_data (desc_in),
      .o_valid(desc_valid),
      .i_ready(desc_pop),
      .o_data (desc_head),
      .o_count(desc_count)
  );

  fv_onebin_pack u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_desc_valid(desc_valid),
      .o_desc_pop  (desc_pop),
      .i_desc      (desc_head),
      .i_out_ready (out_fifo_ready),
      .o_out_valid (item_push),
      .o_out_item  (item),
      .o_busy      (pack_busy)
  );

  alr_fifo #(
      .WIDTH($bits(out_item_t)),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(item_push),
      .o_ready(out_fifo_ready),
      .i_data (item),
      .o_valid(o_out_valid),
      .i_ready(i_out_ready),
      .o_data (o_out_item),
      .o_count(out_count)
  );

  assign o_idle = (reg_fifo_count == '0) && (byp_fifo_count == '0) && !seq_op_valid && !init_busy && !init_done
      && !ctx_op_valid && (arith_in_flight == '0) && !desc_valid && !pack_busy && (out_count == '0)
      && !o_bits_valid;

  assign o_busy = i_reg_valid || i_byp_valid || seq_busy || init_busy || init_done || ctx_op_valid
      || (arith_in_flight != '0) || desc_valid || o_out_valid || o_bits_valid;

`ifndef SYNTHESIS
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) desc_push |-> desc_ready)
  else $error("descriptor fifo overrun");

  a_reg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_reg_valid && !o_reg_ready |=> i_reg_valid && $stable(
      i_reg_count
  ) && $stable(
      i_reg_entries
  ))
  else $error("regular group changed while stalled");

  a_byp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_byp_valid && !o_byp_ready |=> i_byp_valid && $stable(
      i_byp_count
  ) && $stable(
      i_byp_bins
  ))
  else $error("bypass group changed while stalled");

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_item
  ))
  else $error("output item changed while stalled");

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_valid && (o_out_item.kind == OUT_DATA) |-> o_out_item.count inside {2'd1, 2'd2})
  else $error("data item with %0d bytes", o_out_item.count);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_out_valid && !o_bits_valid)
  else $error("idle with output pending");
`endif

endmodule
