module fv_cabac_hpc_miter
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import fv_cabac_hpc_ref_pkg::record_t;
#(
    parameter int unsigned BINS     = 12,
    parameter int unsigned CONTEXTS = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_init_valid,
    input  logic     [          QP_W-1:0] i_init_qp,
    input  logic                          i_valid,
    input  logic     [REG_LANE_CNT_W-1:0] i_count,
    input  hpc_bin_t [         GROUP-1:0] i_bins,
    input  logic                          i_ready,
    output logic                          o_ready,
    output logic                          o_done
);

  localparam int unsigned COUNT_W = $clog2(BINS + GROUP + 1);

  logic                                  ready;
  logic                                  out_valid;
  logic        [REG_LANE_CNT_W-1:0]      out_count;
  hpc_result_t [         GROUP-1:0]      results;
  logic                                  idle;
  logic                                  busy;
  logic                                  init_ready;
  logic                                  accept;

  logic                                  started_r;
  logic                                  load;
  logic                                  ended_r;
  logic        [       COUNT_W-1:0]      sent_r;
  hpc_bin_t    [          BINS-1:0]      queue_r;
  logic        [       COUNT_W-1:0]      fed_r;
  logic                                  feed;

  logic                                  ref_valid;
  record_t                               ref_record;
  logic        [      CONTEXTS-1:0][6:0] core_contexts;
  logic        [      CONTEXTS-1:0][6:0] ref_contexts;

  record_t     [    BINS+GROUP-1:0]      core_log_r;
  logic        [       COUNT_W-1:0]      core_done_r;
  record_t     [          BINS-1:0]      ref_log_r;
  logic        [       COUNT_W-1:0]      ref_done_r;

  logic                                  entries_match;
  logic                                  head_match;
  logic        [          BINS-1:0]      record_match;
  logic                                  range_held;
  logic        [          BINS-1:0]      record_range_held;
  logic                                  contexts_match;

  alr_cabac_hpc #(
      .CONTEXTS(CONTEXTS)
  ) u_core (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .o_idle      (idle),
      .o_busy      (busy),
      .i_init_valid(i_init_valid),
      .o_init_ready(init_ready),
      .i_init_qp   (i_init_qp),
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

  // the reference starts from the contexts the core holds after reset
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_contexts
    assign core_contexts[ctx] = {u_core.u_ctx.ctx_r[ctx].mps, u_core.u_ctx.ctx_r[ctx].state};
  end

  assign o_ready = ready;
  assign load    = i_rst_n && !started_r;
  assign accept  = i_valid && ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      ended_r     <= 1'b0;
      sent_r      <= '0;
      fed_r       <= '0;
      core_done_r <= '0;
      ref_done_r  <= '0;
    end else begin
      started_r <= 1'b1;
      if (accept) begin
        sent_r <= sent_r + COUNT_W'(i_count);
        ended_r <= ended_r || (i_bins[i_count-1'b1].coding.kind == KIND_TERMINATE
                               && i_bins[i_count-1'b1].bin);
      end
      if (feed) begin
        fed_r <= fed_r + 1'b1;
      end
      if (out_valid && i_ready) begin
        core_done_r <= core_done_r + COUNT_W'(out_count);
      end
      if (ref_valid) begin
        ref_done_r <= ref_done_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      if (accept && lane < 32'(i_count) && 32'(sent_r) + lane < BINS) begin
        queue_r[32'(sent_r)+lane] <= i_bins[lane];
      end
      if (out_valid && i_ready && lane < 32'(out_count)) begin
        core_log_r[32'(core_done_r)+lane] <= '{
            range: results[lane].range,
            lps: results[lane].lps,
            shift: results[lane].shift,
            range_next: results[lane].range_next
        };
      end
    end
    if (ref_valid && 32'(ref_done_r) < BINS) begin
      ref_log_r[ref_done_r] <= ref_record;
    end
  end

  // reference, one queued bin a cycle
  assign feed = started_r && (fed_r < sent_r);

  fv_cabac_hpc_ref #(
      .CONTEXTS(CONTEXTS)
  ) u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (load),
      .i_load_contexts(core_contexts),
      .i_valid        (feed),
      .i_terminate    (queue_r[fed_r].coding.kind == KIND_TERMINATE),
      .i_bin          (queue_r[fed_r].bin),
      .i_ctx          (queue_r[fed_r].coding.ctx),
      .o_valid        (ref_valid),
      .o_record       (ref_record),
      .o_contexts     (ref_contexts)
  );

  // checks over the recorded history
  always_comb begin
    for (int index = 0; index < BINS; index++) begin
      record_match[index] = (32'(index) >= 32'(core_done_r)) || (32'(index) >= 32'(ref_done_r))
                         || (core_log_r[index] == ref_log_r[index]);
      record_range_held[index] = (32'(index) >= 32'(core_done_r))
                              || ((core_log_r[index].range >= IRANGE_W'(256))
                                  && (core_log_r[index].range <= IRANGE_W'(510))
                                  && (core_log_r[index].range_next >= IRANGE_W'(256))
                                  && (core_log_r[index].range_next <= IRANGE_W'(510)));
    end
  end

  assign range_held = u_core.u_range.range_r != 8'hff;

  // registered head matches agree with the head entries
  always_comb begin
    head_match = 1'b1;
    for (int lane = 1; lane < GROUP; lane++) begin
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (u_core.u_window.head_valid[lane]) begin
          head_match &= u_core.u_window.head_same_r[earlier][lane] ==
              same_context(u_core.u_window.entry_r[earlier].bin.coding,
                           u_core.u_window.entry_r[lane].bin.coding);
        end
      end
    end
  end

  // every window entry holds the committed state of its context
  always_comb begin
    entries_match = 1'b1;
    for (int position = 0; position < WINDOW; position++) begin
      if (32'(position) < 32'(u_core.u_window.fill_r)
          && u_core.u_window.entry_r[position].bin.coding.kind == KIND_REGULAR) begin
        entries_match &= u_core.u_window.entry_r[position].ctx
                      == u_core.u_ctx.ctx_r[u_core.u_window.entry_r[position].bin.coding.ctx];
      end
    end
  end

  assign o_done = started_r && idle && (core_done_r == sent_r) && (ref_done_r == sent_r)
               && (32'(sent_r) == BINS || ended_r);
  assign contexts_match = !o_done || (core_contexts == ref_contexts);

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // reset once, then at most BINS legal bins, a terminate of value 1 ending the slice
  always_comb begin
    assume (i_rst_n == !first_r);
    assume (!i_init_valid);
    if (load) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        assume (core_contexts[ctx][5:0] <= 6'd62);
      end
    end
    if (i_valid) begin
      assume (i_count != '0 && 32'(i_count) <= GROUP);
      assume (32'(sent_r) + 32'(i_count) <= BINS);
      assume (!ended_r);
      for (int lane = 0; lane < GROUP; lane++) begin
        if (lane < 32'(i_count)) begin
          assume (i_bins[lane].coding.kind == KIND_TERMINATE
                  || 32'(i_bins[lane].coding.ctx) < CONTEXTS);
          assume (lane == 32'(i_count) - 1 || i_bins[lane].coding.kind == KIND_REGULAR
                  || !i_bins[lane].bin);
        end
      end
    end
  end

  // registers hold arbitrary values in the first step, before the reset
  always_comb begin
    if (!first_r && started_r) begin
      assert (record_match == '1);
      assert (32'(core_done_r) <= 32'(sent_r));
      assert (contexts_match);
      assert (entries_match);
      assert (head_match);
    end
    cover (!first_r && o_done && 32'(sent_r) == BINS);
  end
`else
  a_same_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> record_match == '1)
  else $error("four-bin core and one-bin reference differ");

  a_record_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> record_range_held == '1)
  else $error("recorded range outside 256 to 510");

  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> range_held)
  else $error("range register outside 256 to 510");

  a_no_extra_bins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_done_r <= sent_r)
  else $error("core coded more bins than it was given");

  a_head_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> head_match)
  else $error("registered head matches out of step with the entries");

  a_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> entries_match)
  else $error("window entry out of step with the context array");

  a_same_contexts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) contexts_match)
  else $error("context states differ after the last bin");
`endif

endmodule
