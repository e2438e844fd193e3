module alr_cabac_hpc_window
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_hold,

    input  logic                          i_valid,
    output logic                          o_ready,
    input  logic     [REG_LANE_CNT_W-1:0] i_count,
    input  hpc_bin_t [         GROUP-1:0] i_bins,

    output logic     [GROUP-1:0][CTX_W-1:0] o_read_ctx,
    input  hpc_ctx_t [GROUP-1:0]            i_read_state,

    output logic     [GROUP-1:0]            o_write_valid,
    output logic     [GROUP-1:0][CTX_W-1:0] o_write_ctx,
    output hpc_ctx_t [GROUP-1:0]            o_write_state,

    output logic       o_group_valid,
    input  logic       i_group_ready,
    output hpc_group_t o_group,
    output logic       o_group_first,
    output logic       o_snap,

    output logic o_idle
);

  // option 0 takes three bins (or fewer, or none) from the head, option 1 takes four
  localparam int unsigned OPTIONS = 2;

  typedef struct packed {
    hpc_bin_t bin;
    hpc_ctx_t ctx;
  } entry_t;

  // every entry holds the state of its context after all bins already taken
  entry_t   [  WINDOW-1:0]                          entry_r;
  logic     [WINDOW_W-1:0]                          fill_r;
  logic     [   GROUP-1:0][   GROUP-1:0]            head_same_r;
  logic                                             first_r;

  logic                                             accept;
  logic     [WINDOW_W-1:0]                          in_count;
  logic     [   GROUP-1:0]                          head_valid;
  logic     [   GROUP-1:0]                          head_open;
  logic     [WINDOW_W-1:0]                          open_count;
  logic                                             group_end;
  logic     [   GROUP-1:0]                          head_regular;
  logic                                             fire;

  // chained transitions inside the group
  hpc_ctx_t [   GROUP-1:0]                          seen;
  hpc_ctx_t [   GROUP-1:0]                          after;
  logic     [   GROUP-1:0]                          lps;
  logic                                             take_four;
  logic     [   GROUP-1:0]                          taken;

  // next window of each option
  logic     [ OPTIONS-1:0][WINDOW_W-1:0]            taken_count;
  logic     [ OPTIONS-1:0][WINDOW_W-1:0]            fill_next;
  hpc_ctx_t [ OPTIONS-1:0][  WINDOW-1:0]            entry_forward;
  hpc_ctx_t [ OPTIONS-1:0][   GROUP-1:0]            lane_forward;
  entry_t   [ OPTIONS-1:0][  WINDOW-1:0]            entry_next;
  logic     [ OPTIONS-1:0][  WINDOW-1:0]            entry_load;
  logic     [ OPTIONS-1:0][   GROUP-1:0][GROUP-1:0] head_same_next;

  // input
  assign o_ready  = !i_hold && (fill_r <= WINDOW_W'(WINDOW - GROUP));
  assign accept   = i_valid && o_ready;
  assign in_count = accept ? WINDOW_W'(i_count) : '0;

  for (genvar lane = 0; lane < GROUP; lane++) begin : g_read
    assign o_read_ctx[lane] = i_bins[lane].coding.ctx;
  end

  // head of the window
  for (genvar lane = 0; lane < GROUP; lane++) begin : g_head
    assign head_valid[lane]   = fill_r > WINDOW_W'(lane);
    assign head_regular[lane] = entry_r[lane].bin.coding.kind == KIND_REGULAR;
  end

  // a group never reaches past the bin that ends a macroblock, so that the contexts and the
  // range can be saved between two groups
  always_comb begin
    open_count = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      head_open[lane] = head_valid[lane];
      for (int earlier = 0; earlier < lane; earlier++) begin
        head_open[lane] &= !entry_r[earlier].bin.tag.mb_end;
      end
      if (head_open[lane]) begin
        open_count = WINDOW_W'(lane + 1);
      end
    end
  end

  assign fire = head_valid[0] && i_group_ready;

  // state seen by each head bin, its own entry or the latest earlier bin of its context
  always_comb begin
    after = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      seen[lane] = entry_r[lane].ctx;
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (head_same_r[earlier][lane]) begin
          seen[lane] = after[earlier];
        end
      end
      lps[lane] = head_regular[lane] ? (entry_r[lane].bin.bin != seen[lane].mps)
                                     : entry_r[lane].bin.bin;
      after[lane] = next_ctx(seen[lane], entry_r[lane].bin.bin);
    end
  end

  assign take_four = head_open[3] && (|lps);

  // group towards the range stage
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      o_group.lanes[lane].kind = entry_r[lane].bin.coding.kind;
      o_group.lanes[lane].bin = entry_r[lane].bin.bin;
      o_group.lanes[lane].tag = entry_r[lane].bin.tag;
      o_group.lanes[lane].lps = lps[lane];
      o_group.lanes[lane].candidates =
          lps_candidates(seen[lane].state, entry_r[lane].bin.coding.kind);
    end

    // the lps-only unit sits on the first lps, or on lane 3 when lanes 0 to 2 are all mps
    o_group.path = 4'b1000;
    for (int lane = GROUP - 2; lane >= 0; lane--) begin
      if (lps[lane] && head_open[lane]) begin
        o_group.path       = '0;
        o_group.path[lane] = 1'b1;
      end
    end

    o_group.last = '0;
    if (head_open[3]) begin
      o_group.last[3] = take_four;
      o_group.last[2] = !take_four;
    end else begin
      for (int lane = 0; lane < GROUP - 1; lane++) begin
        o_group.last[lane] = head_open[lane] && !head_open[lane+1];
      end
    end
  end

  assign o_group_valid = head_valid[0];
  assign o_group_first = first_r;

  // The contexts of a macroblock's first group are saved as it is taken, before its updates
  // are written, which is the state at the macroblock start.
  assign o_snap = fire && first_r;
  assign group_end = (|(head_open[2:0] & {entry_r[2].bin.tag.mb_end, entry_r[1].bin.tag.mb_end,
      entry_r[0].bin.tag.mb_end})) || (take_four && entry_r[3].bin.tag.mb_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      first_r <= 1'b1;
    end else if (fire) begin
      first_r <= group_end;
    end
  end

  // context write-back, a later lane overrides an earlier one of the same context
  for (genvar lane = 0; lane < GROUP; lane++) begin : g_write
    assign taken[lane]         = fire && head_open[lane] && ((lane < GROUP - 1) || take_four);
    assign o_write_valid[lane] = taken[lane] && head_regular[lane];
    assign o_write_ctx[lane]   = entry_r[lane].bin.coding.ctx;
    assign o_write_state[lane] = after[lane];
  end

  // both next windows are built ahead of the late take_four select
  for (genvar option = 0; option < OPTIONS; option++) begin : g_option
    always_comb begin
      if (!fire) begin
        taken_count[option] = '0;
      end else if (head_open[3]) begin
        taken_count[option] = WINDOW_W'(GROUP - 1 + option);
      end else begin
        taken_count[option] = open_count;
      end
      fill_next[option] = fill_r - taken_count[option] + in_count;

      // updates of the bins taken by this option, into the entries and lanes that stay
      for (int position = 0; position < WINDOW; position++) begin
        entry_forward[option][position] = entry_r[position].ctx;
        for (int lane = 0; lane < GROUP - 1 + option; lane++) begin
          if (fire && head_open[lane] && same_context(
                  entry_r[lane].bin.coding, entry_r[position].bin.coding
              )) begin
            entry_forward[option][position] = after[lane];
          end
        end
      end
      for (int input_lane = 0; input_lane < GROUP; input_lane++) begin
        lane_forward[option][input_lane] = i_read_state[input_lane];
        for (int lane = 0; lane < GROUP - 1 + option; lane++) begin
          if (fire && head_open[lane] && same_context(
                  entry_r[lane].bin.coding, i_bins[input_lane].coding
              )) begin
            lane_forward[option][input_lane] = after[lane];
          end
        end
      end

      // entries move up by the bins taken, input lanes fill in behind them
      for (int position = 0; position < WINDOW; position++) begin
        entry_next[option][position] = entry_r[position];
        entry_load[option][position] = position < 32'(fill_next[option]);
        if (position + 32'(taken_count[option]) < 32'(fill_r)) begin
          entry_next[option][position].bin = entry_r[position+32'(taken_count[option])].bin;
          entry_next[option][position].ctx =
              entry_forward[option][position+32'(taken_count[option])];
        end else begin
          for (int input_lane = 0; input_lane < GROUP; input_lane++) begin
            if (position == 32'(fill_r - taken_count[option]) + input_lane) begin
              entry_next[option][position].bin = i_bins[input_lane];
              entry_next[option][position].ctx = lane_forward[option][input_lane];
            end
          end
        end
      end

      // context matches of the next head, so the chain starts from a register
      head_same_next[option] = '0;
      for (int lane = 1; lane < GROUP; lane++) begin
        for (int earlier = 0; earlier < lane; earlier++) begin
          head_same_next[option][earlier][lane] = same_context(
              entry_next[option][earlier].bin.coding, entry_next[option][lane].bin.coding);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_r <= '0;
    end else begin
      fill_r <= fill_next[take_four];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int position = 0; position < WINDOW; position++) begin
      if ((fire || accept) && entry_load[take_four][position]) begin
        entry_r[position] <= entry_next[take_four][position];
      end
    end
    if (fire || accept) begin
      head_same_r <= head_same_next[take_four];
    end
  end

  assign o_idle = fill_r == '0;

`ifndef SYNTHESIS
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= WINDOW)
  else $error("window holds %0d entries", fill_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid |-> (i_count != '0) && (32'(i_count) <= GROUP))
  else $error("group of %0d bins offered", i_count);

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && !o_ready |=> i_valid && $stable(
      i_count
  ) && $stable(
      i_bins
  ))
  else $error("offered bins changed before they were taken");

  a_head_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire |-> (seen[0].state <= PSTATE_W'(PSTATE_MAX)) || !head_regular[0])
  else $error("context state %0d at the head", seen[0].state);

  logic head_same_held;

  always_comb begin
    head_same_held = 1'b1;
    for (int lane = 1; lane < GROUP; lane++) begin
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (head_valid[lane]) begin
          head_same_held &= head_same_r[earlier][lane] ==
              same_context(entry_r[earlier].bin.coding, entry_r[lane].bin.coding);
        end
      end
    end
  end

  a_head_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) head_same_held)
  else $error("registered head match out of step with the entries");
`endif

endmodule
