// The one-bin procedure follows stage 1 bin by bin, through the bins it takes in a cycle, so
// that every invariant below relates state of the same cycle and k-induction closes.
module fv_cabac_hpc_contexts
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import fv_cabac_hpc_ref_pkg::*;
#(
    parameter int unsigned CONTEXTS = 8
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_valid,
    input logic     [REG_LANE_CNT_W-1:0] i_count,
    input hpc_bin_t [         GROUP-1:0] i_bins,
    input logic                          i_ready
);

  logic                                  ready;
  logic                                  out_valid;
  logic        [REG_LANE_CNT_W-1:0]      out_count;
  hpc_result_t [         GROUP-1:0]      results;
  logic                                  idle;
  logic                                  busy;
  logic                                  init_ready;
  logic                                  accept;
  logic                                  fire;
  logic        [         GROUP-1:0]      taken;
  logic        [      WINDOW_W-1:0]      taken_count;
  logic        [      CONTEXTS-1:0][6:0] core_contexts;

  // bins accepted and not yet taken, in order
  hpc_bin_t    [        WINDOW-1:0]      queue_r;
  logic        [      WINDOW_W-1:0]      queue_count_r;
  hpc_bin_t    [  WINDOW+GROUP-1:0]      queue_shifted;

  // reference contexts, stepped through the bins stage 1 takes
  logic                                  started_r;
  logic        [      CONTEXTS-1:0][6:0] ref_contexts_r;
  logic        [      CONTEXTS-1:0][6:0] ref_contexts_nxt;
  logic        [         GROUP-1:0][6:0] ref_seen;
  logic        [         GROUP-1:0]      ref_lps;


  logic                                  queue_match;
  logic                                  entries_match;
  logic                                  head_match;
  logic                                  stage1_match;
  logic                                  offer_match;

  alr_cabac_hpc #(
      .CONTEXTS(CONTEXTS)
  ) u_core (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .o_idle      (idle),
      .o_busy      (busy),
      .i_init_valid(1'b0),
      .o_init_ready(init_ready),
      .i_init_qp   ('0),
      .i_restore   (1'b0),
      .i_reinit    (1'b0),
      .i_valid     (i_valid),
      .o_ready     (ready),
      .i_count     (i_count),
      .i_bins      (i_bins),
      .o_valid     (out_valid),
      .i_ready     (i_ready),
      .o_count     (out_count),
      .o_results   (results)
  );

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_contexts
    assign core_contexts[ctx] = {u_core.u_ctx.ctx_r[ctx].mps, u_core.u_ctx.ctx_r[ctx].state};
  end

  assign accept      = i_valid && ready;
  assign fire        = u_core.u_window.fire;
  assign taken       = u_core.u_window.taken;
  assign taken_count = WINDOW_W'($countones(taken));

  // queue
  always_comb begin
    queue_shifted = '0;
    for (int position = 0; position < WINDOW; position++) begin
      if (position >= 32'(taken_count)) begin
        queue_shifted[position-32'(taken_count)] = queue_r[position];
      end
    end
    for (int lane = 0; lane < GROUP; lane++) begin
      if (accept && lane < 32'(i_count)) begin
        queue_shifted[32'(queue_count_r)-32'(taken_count)+lane] = i_bins[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r - taken_count + (accept ? WINDOW_W'(i_count) : '0);
    end
    queue_r <= queue_shifted[WINDOW-1:0];
  end

  // contexts through the bins taken by stage 1
  always_comb begin
    coder_t  coder;
    record_t record;
    coder            = '0;
    record           = '0;
    ref_contexts_nxt = ref_contexts_r;
    ref_seen         = '0;
    ref_lps          = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      if (taken[lane]) begin
        ref_seen[lane] = ref_contexts_nxt[queue_r[lane].coding.ctx];
        coder = one_bin(
          '{ctx: ref_seen[lane], range: 9'd510},
          queue_r[lane].coding.kind == KIND_TERMINATE,
          queue_r[lane].bin,
          record
        );
        ref_lps[lane] = record.lps;
        if (queue_r[lane].coding.kind == KIND_REGULAR) begin
          ref_contexts_nxt[queue_r[lane].coding.ctx] = coder.ctx;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
    end
    ref_contexts_r <= (i_rst_n && !started_r) ? core_contexts : ref_contexts_nxt;
  end

  // invariants and outputs, all of the same cycle
  always_comb begin
    queue_match   = queue_count_r == u_core.u_window.fill_r;
    entries_match = 1'b1;
    for (int position = 0; position < WINDOW; position++) begin
      if (32'(position) < 32'(u_core.u_window.fill_r)) begin
        queue_match &= u_core.u_window.entry_r[position].bin == queue_r[position];
        queue_match &= (queue_r[position].coding.kind == KIND_TERMINATE)
                    || (32'(queue_r[position].coding.ctx) < CONTEXTS);
        if (queue_r[position].coding.kind == KIND_REGULAR) begin
          entries_match &= {u_core.u_window.entry_r[position].ctx.mps,
                            u_core.u_window.entry_r[position].ctx.state}
                        == core_contexts[queue_r[position].coding.ctx];
        end
      end
    end

    head_match = 1'b1;
    for (int lane = 1; lane < GROUP; lane++) begin
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (u_core.u_window.head_valid[lane]) begin
          head_match &= u_core.u_window.head_same_r[earlier][lane] ==
              same_context(queue_r[earlier].coding, queue_r[lane].coding);
        end
      end
    end

    stage1_match = 1'b1;
    for (int lane = 0; lane < GROUP; lane++) begin
      if (taken[lane]) begin
        stage1_match &= u_core.u_window.lps[lane] == ref_lps[lane];
        if (queue_r[lane].coding.kind == KIND_REGULAR) begin
          stage1_match &= {u_core.u_window.seen[lane].mps, u_core.u_window.seen[lane].state}
                       == ref_seen[lane];
        end
      end
    end

    offer_match = 1'b1;
    if (fire) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        if (taken[lane]) begin
          offer_match &= u_core.u_window.o_group.lanes[lane].kind == queue_r[lane].coding.kind;
          offer_match &= u_core.u_window.o_group.lanes[lane].bin == queue_r[lane].bin;
          offer_match &= u_core.u_window.o_group.lanes[lane].tag == queue_r[lane].tag;
          offer_match &= u_core.u_window.o_group.lanes[lane].lps == ref_lps[lane];
          offer_match &= u_core.u_window.o_group.lanes[lane].candidates == lps_candidates(
              ref_seen[lane][5:0], queue_r[lane].coding.kind
          );
        end
      end
      offer_match &= u_core.u_window.o_group.last == 4'(1 << (taken_count - 1'b1));
      offer_match &= u_core.u_window.o_group.path
                  == ((ref_lps[0]) ? 4'b0001
                   : (ref_lps[1] && taken_count > 1) ? 4'b0010
                   : (ref_lps[2] && taken_count > 2) ? 4'b0100 : 4'b1000);
      offer_match &= (taken_count != 4) || (|ref_lps);
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    if (i_valid) begin
      assume (i_count != '0 && 32'(i_count) <= GROUP);
      for (int lane = 0; lane < GROUP; lane++) begin
        if (lane < 32'(i_count)) begin
          assume (i_bins[lane].coding.kind == KIND_TERMINATE
                  || 32'(i_bins[lane].coding.ctx) < CONTEXTS);
        end
      end
    end
    if (i_rst_n && !started_r) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        assume (core_contexts[ctx][5:0] <= 6'd62);
      end
    end
  end

  always_comb begin
    if (!first_r) begin
      assert (32'(u_core.u_window.fill_r) <= WINDOW);
      assert (!u_core.u_ctx.walk_r);
      assert (queue_match);
      assert (entries_match);
      assert (head_match);
      assert (stage1_match);
      assert (offer_match);
      if (started_r) begin
        assert (ref_contexts_r == core_contexts);
      end else begin
        assert (u_core.u_window.fill_r == '0);
      end
    end
  end
`endif

endmodule
