// The four-bin coder against the one-bin coder on the same slice of up to BINS regular, bypass
// and terminate bins. Both start from the same free contexts. One place of the stream is chosen
// freely, and the bit there must agree, as must the bytes and bins of the slice and the bits of
// one freely chosen macroblock.
module fv_cabac_miter
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
#(
    parameter int unsigned BINS      = 12,
    parameter int unsigned CONTEXTS  = 8,
    parameter int unsigned DEADLINE  = 40,
    parameter bit          FREE_INIT = 1'b1
) (
    input logic i_clk,

    // slice, taken in the first cycle
    input logic        [BINS-1:0][1:0] i_kind,
    input logic        [BINS-1:0]      i_bin,
    input logic        [BINS-1:0][2:0] i_ctx,
    input logic        [BINS-1:0]      i_mb_end,
    input logic        [     3:0]      i_length,
    input slice_info_t                 i_slice,
    input logic        [     7:0]      i_position,
    input logic        [     3:0]      i_mb_pick,

    // group sizes of each channel and coder, free in every cycle
    input logic [REG_LANE_CNT_W-1:0] i_core_group,
    input logic [BYP_LANE_CNT_W-1:0] i_core_byp_group,
    input logic [REG_LANE_CNT_W-1:0] i_ref_group,
    input logic [BYP_LANE_CNT_W-1:0] i_ref_byp_group
);

  localparam logic [1:0] BIN_REGULAR = 2'd0;
  localparam logic [1:0] BIN_BYPASS = 2'd1;
  localparam logic [1:0] BIN_TERMINATE = 2'd2;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned INDEX_W = 4;

  logic first_r = 1'b1;
  logic rst_n;

  assign rst_n = !first_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // four-bin coder on the slice
  logic       [        3:0] length_r;
  logic       [        7:0] position_r;
  logic       [        3:0] mb_pick_r;
  logic                     started_r;
  logic       [        7:0] cycle_r;
  reg_entry_t [  SLOTS-1:0] entries;
  logic       [INDEX_W-1:0] entry_total;
  logic       [  SLOTS-1:0] bypass;
  logic       [INDEX_W-1:0] bypass_total;
  logic                     core_seen;
  logic                     core_bit;
  logic       [        7:0] core_stream_bits;
  logic                     core_ended;
  logic       [       31:0] core_bins;
  logic       [        3:0] core_mbs;
  logic                     core_picked;
  mb_bits_t                 core_pick_bits;
  logic                     core_verdict_valid;
  logic                     core_verdict_pcm;

  fv_cabac_slice_core #(
      .BINS    (BINS),
      .CONTEXTS(CONTEXTS),
      .SLOTS   (SLOTS),
      .INDEX_W (INDEX_W)
  ) u_slice (
      .i_clk          (i_clk),
      .i_first        (first_r),
      .i_kind         (i_kind),
      .i_bin          (i_bin),
      .i_ctx          (i_ctx),
      .i_mb_end       (i_mb_end),
      .i_length       (i_length),
      .i_slice        (i_slice),
      .i_position     (i_position),
      .i_mb_pick      (i_mb_pick),
      .i_group        (i_core_group),
      .i_byp_group    (i_core_byp_group),
      .o_kind         (),
      .o_bin          (),
      .o_ctx          (),
      .o_mb_end       (),
      .o_length       (length_r),
      .o_position     (position_r),
      .o_mb_pick      (mb_pick_r),
      .o_started      (started_r),
      .o_cycle        (cycle_r),
      .o_entries      (entries),
      .o_entry_total  (entry_total),
      .o_bypass       (bypass),
      .o_bypass_total (bypass_total),
      .o_seen         (core_seen),
      .o_bit          (core_bit),
      .o_stream_bits  (core_stream_bits),
      .o_ended        (core_ended),
      .o_bins         (core_bins),
      .o_mbs          (core_mbs),
      .o_picked       (core_picked),
      .o_pick_bits    (core_pick_bits),
      .o_verdict_valid(core_verdict_valid),
      .o_verdict_pcm  (core_verdict_pcm)
  );

  // one-bin coder
  logic                            ref_reg_valid;
  logic                            ref_reg_ready;
  logic       [REG_LANE_CNT_W-1:0] ref_reg_count;
  reg_entry_t [     REG_LANES-1:0] ref_reg_entries;
  logic                            ref_byp_valid;
  logic                            ref_byp_ready;
  logic       [BYP_LANE_CNT_W-1:0] ref_byp_count;
  logic       [     BYP_LANES-1:0] ref_byp_bins;
  logic                            ref_out_valid;
  out_item_t                       ref_out_item;
  logic                            ref_bits_valid;
  mb_bits_t                        ref_bits;
  logic                            ref_idle;
  logic                            ref_busy;

  fv_cabac_feed #(
      .SLOTS  (SLOTS),
      .INDEX_W(INDEX_W)
  ) u_ref_feed (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_start       (started_r),
      .i_entries     (entries),
      .i_entry_total (entry_total),
      .i_bypass      (bypass),
      .i_bypass_total(bypass_total),
      .i_group       (i_ref_group),
      .i_byp_group   (i_ref_byp_group),
      .o_reg_valid   (ref_reg_valid),
      .i_reg_ready   (ref_reg_ready),
      .o_reg_count   (ref_reg_count),
      .o_reg_entries (ref_reg_entries),
      .o_byp_valid   (ref_byp_valid),
      .i_byp_ready   (ref_byp_ready),
      .o_byp_count   (ref_byp_count),
      .o_byp_bins    (ref_byp_bins)
  );

  fv_onebin #(
      .REG_FIFO_DEPTH(2),
      .BYP_FIFO_DEPTH(2),
      .CONTEXTS      (CONTEXTS),
      .FREE_INIT     (FREE_INIT)
  ) u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_flush      (1'b0),
      .o_idle       (ref_idle),
      .o_busy       (ref_busy),
      .i_reg_valid  (ref_reg_valid),
      .o_reg_ready  (ref_reg_ready),
      .i_reg_count  (ref_reg_count),
      .i_reg_entries(ref_reg_entries),
      .i_byp_valid  (ref_byp_valid),
      .o_byp_ready  (ref_byp_ready),
      .i_byp_count  (ref_byp_count),
      .i_byp_bins   (ref_byp_bins),
      .o_out_valid  (ref_out_valid),
      .i_out_ready  (1'b1),
      .o_out_item   (ref_out_item),
      .o_bits_valid (ref_bits_valid),
      .o_bits       (ref_bits)
  );

  // what the one-bin coder gives
  logic            ref_seen;
  logic            ref_bit;
  logic     [ 7:0] ref_stream_bits;
  logic            ref_ended;
  logic     [31:0] ref_bins;
  logic     [ 3:0] ref_mbs;
  logic            ref_picked;
  mb_bits_t        ref_pick_bits;

  fv_cabac_watch u_ref_watch (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_position   (position_r),
      .i_mb_pick    (mb_pick_r),
      .i_out_valid  (ref_out_valid),
      .i_out_ready  (1'b1),
      .i_out_item   (ref_out_item),
      .i_bits_valid (ref_bits_valid),
      .i_bits       (ref_bits),
      .o_seen       (ref_seen),
      .o_bit        (ref_bit),
      .o_stream_bits(ref_stream_bits),
      .o_ended      (ref_ended),
      .o_bins       (ref_bins),
      .o_mbs        (ref_mbs),
      .o_picked     (ref_picked),
      .o_pick_bits  (ref_pick_bits)
  );

`ifdef FORMAL
  logic contexts_set_r = 1'b0;

  always_ff @(posedge i_clk) begin
    contexts_set_r <= started_r;
  end

  // a slice of one to BINS bins that starts with a regular bin and ends with the terminate bin
  // of value 1 that closes its last macroblock
  always_comb begin
    if (first_r) begin
      assume (i_length != '0 && 32'(i_length) <= BINS);
      for (int index = 0; index < BINS; index++) begin
        assume (i_kind[index] inside {BIN_REGULAR, BIN_BYPASS, BIN_TERMINATE});
        assume (32'(i_ctx[index]) < CONTEXTS);
        if (index == 0) begin
          assume (i_kind[index] != BIN_BYPASS);
        end
        if (index + 1 == 32'(i_length)) begin
          assume (i_kind[index] == BIN_TERMINATE && i_bin[index] && i_mb_end[index]);
        end else if (index + 1 < 32'(i_length)) begin
          assume (i_kind[index] != BIN_TERMINATE || !i_bin[index]);
        end
      end
    end
    // both coders start from the same contexts, taken after the reset cycle
    if (started_r && !contexts_set_r) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        assume (u_ref.u_ctx.ctx_r[index].state <= 6'd62);
        assume (u_slice.u_core.u_hpc.u_ctx.ctx_r[index].state == u_ref.u_ctx.ctx_r[index].state);
        assume (u_slice.u_core.u_hpc.u_ctx.ctx_r[index].mps == u_ref.u_ctx.ctx_r[index].mps);
      end
    end
    if (!first_r) begin
      assume (i_core_group != '0 && 32'(i_core_group) <= REG_LANES);
      assume (i_ref_group != '0 && 32'(i_ref_group) <= REG_LANES);
      assume (i_core_byp_group != '0 && 32'(i_core_byp_group) <= BYP_LANES);
      assume (i_ref_byp_group != '0 && 32'(i_ref_byp_group) <= BYP_LANES);
    end
  end

  always_comb begin
    if (!first_r) begin
      if (core_seen && ref_seen) begin
        assert (core_bit == ref_bit);
      end
      if (32'(cycle_r) >= DEADLINE) begin
        assert (core_ended && ref_ended);
      end
      if (core_ended && ref_ended) begin
        assert (core_stream_bits == ref_stream_bits);
        assert (core_bins == ref_bins);
        assert (core_mbs == ref_mbs);
        assert (core_picked == ref_picked);
        if (core_picked && ref_picked) begin
          assert (core_pick_bits == ref_pick_bits);
        end
      end
      assert (!core_verdict_valid || !core_verdict_pcm);
    end
    cover (!first_r && core_ended && ref_ended && (32'(length_r) == BINS));
  end
`else
  a_miter_bit :
  assert property (@(posedge i_clk) disable iff (first_r) core_seen && ref_seen |-> core_bit == ref_bit)
  else
    $error(
        "stream bit %0d is %0d in the four-bin coder and %0d in the one-bin coder",
        position_r,
        core_bit,
        ref_bit
    );

  a_miter_slice :
  assert property (@(posedge i_clk) disable iff (first_r)
    core_ended && ref_ended |-> (core_stream_bits == ref_stream_bits) && (core_bins == ref_bins)
        && (core_mbs == ref_mbs) && (core_picked == ref_picked))
  else
    $error(
        "slice of %0d and %0d bits, %0d and %0d bins",
        core_stream_bits,
        ref_stream_bits,
        core_bins,
        ref_bins
    );

  a_miter_mb_bits :
  assert property (@(posedge i_clk) disable iff (first_r)
    core_picked && ref_picked |-> core_pick_bits == ref_pick_bits)
  else
    $error(
        "macroblock %0d has %0d and %0d bits", mb_pick_r, core_pick_bits.bits, ref_pick_bits.bits
    );

  a_miter_deadline :
  assert property (@(posedge i_clk) disable iff (first_r)
    32'(cycle_r) >= DEADLINE |-> core_ended && ref_ended)
  else $error("slice not ended after %0d cycles", DEADLINE);

  a_miter_commit :
  assert property (@(posedge i_clk) disable iff (first_r) core_verdict_valid |-> !core_verdict_pcm)
  else $error("macroblock of a 12-bin slice aborted");
`endif

endmodule
