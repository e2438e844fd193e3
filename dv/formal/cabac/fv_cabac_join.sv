module fv_cabac_join
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import fv_cabac_hpc_ref_pkg::*;
  import fv_cabac_std_pkg::*;
#(
    parameter int unsigned BINS     = 12,
    parameter int unsigned CONTEXTS = 8,
    parameter int unsigned DEADLINE = 40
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
    input logic [BYP_LANE_CNT_W-1:0] i_core_byp_group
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
  logic     [BINS-1:0][1:0] kind_r;
  logic     [BINS-1:0]      bin_r;
  logic     [BINS-1:0][2:0] ctx_r;
  logic     [BINS-1:0]      mb_end_r;
  logic     [     3:0]      length_r;
  logic     [     7:0]      position_r;
  logic     [     3:0]      mb_pick_r;
  logic     [     7:0]      cycle_r;
  logic                     core_seen;
  logic                     core_bit;
  logic     [     7:0]      core_stream_bits;
  logic                     core_ended;
  logic     [    31:0]      core_bins;
  logic     [     3:0]      core_mbs;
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
      .o_kind         (kind_r),
      .o_bin          (bin_r),
      .o_ctx          (ctx_r),
      .o_mb_end       (mb_end_r),
      .o_length       (length_r),
      .o_position     (position_r),
      .o_mb_pick      (mb_pick_r),
      .o_started      (),
      .o_cycle        (cycle_r),
      .o_entries      (),
      .o_entry_total  (),
      .o_bypass       (),
      .o_bypass_total (),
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

  // the standard on the same bins and contexts, formed once the contexts are known
  logic      [CONTEXTS-1:0][6:0] contexts;
  standard_t                     expected;
  logic      [         3:0]      expected_mbs;
  standard_t                     expected_r;
  logic      [         3:0]      expected_mbs_r;

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_contexts
    assign contexts[ctx] = {
      u_slice.u_core.u_hpc.u_ctx.ctx_r[ctx].mps, u_slice.u_core.u_hpc.u_ctx.ctx_r[ctx].state
    };
  end

  always_comb begin
    logic    [   CONTEXTS-1:0][6:0] states;
    coder_t                         coder;
    record_t                        record;
    logic    [STD_COUNT_W-1:0]      place;
    states       = contexts;
    coder        = '{ctx: '0, range: 9'd510};
    expected     = '0;
    expected_mbs = '0;
    place        = STD_COUNT_W'(position_r) + 1'b1;
    for (int index = 0; index < BINS; index++) begin
      if (index < 32'(length_r)) begin
        if (kind_r[index] == BIN_BYPASS) begin
          expected = encode_bypass(expected, bin_r[index], coder.range, place);
        end else begin
          coder = one_bin(
            '{ctx: states[ctx_r[index]], range: coder.range},
            kind_r[index] == BIN_TERMINATE,
            bin_r[index],
            record
          );
          if (kind_r[index] == BIN_REGULAR) begin
            states[ctx_r[index]] = coder.ctx;
          end
          if (record.lps) begin
            expected.low = expected.low + STD_LOW_W'(record.range - (record.range_next >> record.shift));
          end
          for (int step = 0; step < 7; step++) begin
            if (step < 32'(record.shift)) begin
              expected = renorm(expected, place);
            end
          end
          if ((kind_r[index] == BIN_TERMINATE) && bin_r[index]) begin
            expected = encode_flush(expected, place);
          end
          expected_mbs = expected_mbs + 4'(mb_end_r[index]);
        end
      end
    end
  end

  // the contexts as the first group reads them, after the initialization
  logic capture;
  logic captured_r = 1'b0;

  assign capture = u_slice.u_core.u_hpc.u_window.fire && !captured_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      captured_r <= 1'b0;
    end else if (capture) begin
      captured_r <= 1'b1;
    end
    if (capture) begin
      expected_r     <= expected;
      expected_mbs_r <= expected_mbs;
    end
  end

  a_join_bit :
  assert property (@(posedge i_clk) disable iff (first_r || !captured_r)
    core_seen |-> core_bit == (expected_r.known && expected_r.value))
  else
    $error(
        "stream bit %0d is %0d in the four-bin coder and %0d in the standard",
        position_r,
        core_bit,
        expected_r.known && expected_r.value
    );

  a_join_slice :
  assert property (@(posedge i_clk) disable iff (first_r || !captured_r)
    core_ended |-> (core_stream_bits == 8'((expected_r.written + STD_COUNT_W'(6)) >> 3 << 3))
        && (core_bins == 32'(length_r)) && (core_mbs == expected_mbs_r))
  else
    $error(
        "slice of %0d bits and %0d bins, the standard writes %0d bits",
        core_stream_bits,
        core_bins,
        expected_r.written - 1'b1
    );

  a_join_deadline :
  assert property (@(posedge i_clk) disable iff (first_r || !captured_r)
    32'(cycle_r) >= DEADLINE |-> core_ended)
  else $error("slice not ended after %0d cycles", DEADLINE);

  a_join_commit :
  assert property (@(posedge i_clk) disable iff (first_r || !captured_r)
    core_verdict_valid |-> !core_verdict_pcm)
  else $error("macroblock of a 12-bin slice aborted");

endmodule
