module tb_cabac_hpc;

  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;

  localparam int unsigned CYCLES_PER_BIN_LIMIT = 8;
  localparam int unsigned BYPASS_PER_CYCLE = 8;

  typedef struct {
    byte         code;
    int unsigned value;
    int unsigned ctx;
    int unsigned bypass;
    int unsigned mb_end;
  } item_t;

  typedef struct {
    int unsigned range;
    int unsigned lps;
    int unsigned shift;
    int unsigned range_next;
  } expect_t;

  logic                                 clk;
  logic                                 gated_clk;
  logic                                 rst_n;
  logic                                 flush;
  logic                                 idle;
  logic                                 busy;
  logic                                 init_valid;
  logic                                 init_ready;
  logic            [          QP_W-1:0] init_qp;
  logic                                 in_valid;
  logic                                 in_ready;
  logic            [REG_LANE_CNT_W-1:0] in_count;
  hpc_bin_t        [         GROUP-1:0] in_bins;
  logic                                 out_valid;
  logic                                 out_ready;
  logic            [REG_LANE_CNT_W-1:0] out_count;
  hpc_result_t     [         GROUP-1:0] out_results;

  item_t                                items                [$];
  expect_t                              expects              [$];
  int unsigned                          expect_index         [$];
  int unsigned                          bin_item             [$];

  // run options
  int unsigned                          stall_percent;
  int unsigned                          backpressure_percent;
  int unsigned                          aborts;
  int unsigned                          random_lanes;
  int unsigned                          measure;
  int unsigned                          seed;
  string                                build;

  // progress
  int unsigned                          next_item;
  int unsigned                          checked;
  int unsigned                          slice_item;
  int unsigned                          errors;
  int unsigned                          aborts_done;
  int unsigned                          lanes_offered;
  logic                                 in_taken;
  int unsigned                          bypass_debt;
  longint unsigned                      cycle;
  longint unsigned                      watchdog;

  // throughput
  longint unsigned                      regular_bins;
  longint unsigned                      terminate_bins;
  longint unsigned                      bypass_bins;
  longint unsigned                      group_cycles;
  longint unsigned                      active_cycles;
  longint unsigned                      init_cycles;
  longint unsigned                      groups_of            [5];

  // miter against the one-bin reference, on its own random bins
  localparam int unsigned MITER_BINS = 12;
  logic                             miter_rst_n;
  logic                             miter_init_valid;
  logic        [          QP_W-1:0] miter_init_qp;
  logic                             miter_valid;
  logic                             miter_in_ready;
  logic        [REG_LANE_CNT_W-1:0] miter_count;
  hpc_bin_t    [         GROUP-1:0] miter_bins;
  logic                             miter_ready;
  logic                             miter_done;
  int unsigned                      miter_episodes;
  bit                               miter_finished;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  alr_clk_gate u_gate (
      .i_clk  (clk),
      .i_en   (busy),
      .i_rst_n(rst_n),
      .o_clk  (gated_clk)
  );

  alr_cabac_hpc u_dut (
      .i_clk       (gated_clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .o_idle      (idle),
      .o_busy      (busy),
      .i_init_valid(init_valid),
      .o_init_ready(init_ready),
      .i_init_qp   (init_qp),
      .i_restore   (1'b0),
      .i_reinit    (1'b0),
      .i_valid     (in_valid),
      .o_ready     (in_ready),
      .i_count     (in_count),
      .i_bins      (in_bins),
      .o_valid     (out_valid),
      .i_ready     (out_ready),
      .o_count     (out_count),
      .o_results   (out_results)
  );

  fv_cabac_hpc_miter #(
      .BINS(MITER_BINS)
  ) u_miter (
      .i_clk       (clk),
      .i_rst_n     (miter_rst_n),
      .i_init_valid(miter_init_valid),
      .i_init_qp   (miter_init_qp),
      .i_valid     (miter_valid),
      .i_count     (miter_count),
      .i_bins      (miter_bins),
      .i_ready     (miter_ready),
      .o_ready     (miter_in_ready),
      .o_done      (miter_done)
  );

  // stimulus and expected results from the reference coder
  task automatic load_files();
    int          handle;
    string       line;
    item_t       item;
    expect_t     expected;
    int unsigned fields;
    handle = $fopen({build, "/stim.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/stim.txt", build);
    while ($fgets(
        line, handle
    ) > 0) begin
      item      = '{default: 0};
      item.code = line[0];
      unique case (item.code)
        "S", "E": fields = $sscanf(line.substr(2, line.len() - 1), "%d", item.value);
        "R":
        fields = $sscanf(
            line.substr(
                2, line.len() - 1
            ),
            "%d %d %d %d",
            item.ctx,
            item.value,
            item.bypass,
            item.mb_end
        );
        "T":
        fields = $sscanf(line.substr(2, line.len() - 1), "%d %d %d", item.value, item.bypass,
                         item.mb_end);
        default: $fatal(1, "bad stimulus line %s", line);
      endcase
      expect_index.push_back(expects.size());
      items.push_back(item);
      if (item.code inside {"R", "T"}) begin
        bin_item.push_back(items.size() - 1);
        expects.push_back('{default: 0});
      end
    end
    $fclose(handle);

    handle = $fopen({build, "/expect.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/expect.txt", build);
    for (int unsigned index = 0; index < expects.size(); index++) begin
      fields = $fscanf(handle, "%d %d %d %d", expected.range, expected.lps, expected.shift,
                       expected.range_next);
      if (fields != 4) $fatal(1, "expect.txt ends at bin %0d", index);
      expects[index] = expected;
    end
    $fclose(handle);
  endtask

  function automatic bit is_bin(int unsigned index);
    return index < items.size() && items[index].code inside {"R", "T"};
  endfunction

  // sum over contexts of (ctxIdx + 1) * (valMPS * 64 + pStateIdx), as the reference prints it
  function automatic int unsigned context_checksum();
    int unsigned sum = 0;
    for (int unsigned ctx = 0; ctx < CTX_COUNT; ctx++) begin
      sum += (ctx + 1) * {u_dut.u_ctx.ctx_r[ctx].mps, u_dut.u_ctx.ctx_r[ctx].state};
    end
    return sum;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic check_results();
    for (int unsigned lane = 0; lane < 32'(out_count); lane++) begin
      expect_t     expected;
      item_t       item;
      hpc_result_t result;
      item     = items[bin_item[checked]];
      expected = expects[checked];
      result   = out_results[lane];
      if (32'(result.range) != expected.range || 32'(result.lps) != expected.lps
          || 32'(result.shift) != expected.shift || 32'(result.range_next) != expected.range_next
          || result.bin != item.value[0] || (result.kind == KIND_TERMINATE) != (item.code == "T")
          || 32'(result.tag.bypass_count) != item.bypass || 32'(result.tag.mb_end) != item.mb_end)
      begin
        errors++;
        $error({"bin %0d (%s ctx %0d bin %0d): range %0d lps %0d shift %0d next %0d, ",
                "expected %0d %0d %0d %0d"}, checked, string'(item.code), item.ctx, item.value,
                 result.range, result.lps, result.shift, result.range_next, expected.range,
                 expected.lps, expected.shift, expected.range_next);
        if (errors > 10) $fatal(1, "too many mismatches");
      end
      if (item.code == "T") terminate_bins++;
      else regular_bins++;
      bypass_bins += item.bypass;
      if (measure != 0) bypass_debt += item.bypass;
      checked++;
    end
  endtask

  // drop everything and restart the current slice from its start token
  task automatic abort(bit by_reset);
    in_valid   = 1'b0;
    init_valid = 1'b0;
    out_ready  = 1'b0;
    if (by_reset) rst_n = 1'b0;
    else flush = 1'b1;
    repeat (by_reset ? 3 : 1) @(negedge clk);
    rst_n = 1'b1;
    flush = 1'b0;
    aborts_done++;
    next_item     = slice_item;
    checked       = expect_index[slice_item];
    lanes_offered = 0;
    bypass_debt   = 0;
  endtask

  // episodes of up to 12 bins over 8 contexts, each from a reset and the contexts left behind
  initial begin
    int unsigned sent;
    bit          ended;
    bit          taken;
    int unsigned one_percent;
    int unsigned waited;

    miter_finished   = 1'b0;
    miter_rst_n      = 1'b0;
    miter_init_valid = 1'b0;
    miter_init_qp    = '0;
    miter_valid      = 1'b0;
    miter_count      = '0;
    miter_bins       = '0;
    miter_ready      = 1'b0;
    if (!$value$plusargs("miter_episodes=%d", miter_episodes)) miter_episodes = 2000;
    repeat (3) @(negedge clk);
    miter_rst_n = 1'b1;
    @(negedge clk);
    miter_init_valid = 1'b1;
    miter_init_qp    = QP_W'(22);
    @(negedge clk);
    miter_init_valid = 1'b0;
    while (!u_miter.u_core.o_idle) @(negedge clk);

    for (int unsigned episode = 0; episode < miter_episodes; episode++) begin
      miter_rst_n = 1'b0;
      @(negedge clk);
      miter_rst_n = 1'b1;
      sent        = 0;
      ended       = 1'b0;
      taken       = 1'b1;
      waited      = 0;
      one_percent = (episode % 3 == 0) ? 10 : (episode % 3 == 1) ? 50 : 90;
      do begin
        @(negedge clk);
        waited++;
        if (waited > 200) $fatal(1, "miter episode %0d does not finish", episode);
        miter_ready = !chance(20);
        if (miter_valid && !taken) begin
          // held until taken
        end else if (sent < MITER_BINS && !ended && !chance(20)) begin
          int unsigned count;
          count       = 1 + $urandom % ((MITER_BINS - sent < GROUP) ? MITER_BINS - sent : GROUP);
          miter_valid = 1'b1;
          miter_count = REG_LANE_CNT_W'(count);
          for (int unsigned lane = 0; lane < GROUP; lane++) begin
            miter_bins[lane].coding.kind = chance(8) ? KIND_TERMINATE : KIND_REGULAR;
            miter_bins[lane].coding.ctx  = CTX_W'($urandom % 8);
            miter_bins[lane].bin         = chance(one_percent);
            miter_bins[lane].tag         = '0;
            if (miter_bins[lane].coding.kind == KIND_TERMINATE && lane + 1 < count) begin
              miter_bins[lane].bin = 1'b0;
            end
          end
        end else begin
          miter_valid = 1'b0;
        end
        taken = miter_valid && miter_in_ready;
        if (taken) begin
          sent += 32'(miter_count);
          ended = miter_bins[miter_count-1].coding.kind == KIND_TERMINATE
               && miter_bins[miter_count-1].bin;
        end
      end while (!miter_done || miter_valid);
    end
    miter_finished = 1'b1;
  end

  initial begin
    int unsigned abort_at[$];

    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("backpressure=%d", backpressure_percent)) backpressure_percent = 0;
    if (!$value$plusargs("aborts=%d", aborts)) aborts = 0;
    if (!$value$plusargs("random_lanes=%d", random_lanes)) random_lanes = 0;
    if (!$value$plusargs("measure=%d", measure)) measure = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_files();
    $display("%0d items, %0d bins", items.size(), expects.size());

    for (int unsigned index = 0; index < aborts; index++) begin
      abort_at.push_back(1 + $urandom % (expects.size() + 1));
    end
    abort_at.sort();

    rst_n      = 1'b0;
    flush      = 1'b0;
    init_valid = 1'b0;
    init_qp    = '0;
    in_valid   = 1'b0;
    in_count   = '0;
    in_bins    = '0;
    out_ready  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n      = 1'b1;

    watchdog   = 64'(expects.size()) * CYCLES_PER_BIN_LIMIT + 64'(items.size()) * 64 + 10000;
    next_item  = 0;
    checked    = 0;
    slice_item = 0;

    while (next_item < items.size() || checked < expects.size()) begin
      @(negedge clk);
      cycle++;
      if (cycle > watchdog)
        $fatal(1, "watchdog: %0d of %0d bins after %0d cycles", checked, expects.size(), cycle);

      // abort in mid-traffic, alternately by flush and by reset
      if (abort_at.size() != 0 && checked >= abort_at[0] && !idle) begin
        void'(abort_at.pop_front());
        abort(abort_at.size() % 2 == 1);
        continue;
      end

      // inputs for the next clock edge; every ready is a function of registers only, so a
      // transfer is known as soon as its valid is chosen

      // results, stage 3 taking at most 8 bypass bins a cycle
      out_ready   = (bypass_debt <= BYPASS_PER_CYCLE) && !chance(backpressure_percent);
      bypass_debt = (bypass_debt > BYPASS_PER_CYCLE) ? bypass_debt - BYPASS_PER_CYCLE : 0;
      if (out_valid && out_ready) begin
        check_results();
        group_cycles++;
        groups_of[out_count]++;
      end

      // slice tokens and bins
      init_valid = 1'b0;
      if (in_valid && !in_taken) begin
        // held until taken
      end else if (next_item < items.size() && items[next_item].code == "S") begin
        in_valid = 1'b0;
        if (idle && checked == expect_index[next_item]) begin
          slice_item = next_item;
          init_valid = 1'b1;
          init_qp    = QP_W'(items[next_item].value);
          next_item++;
        end
      end else if (next_item < items.size() && items[next_item].code == "E") begin
        in_valid = 1'b0;
        if (idle && checked == expect_index[next_item]) begin
          if (context_checksum() != items[next_item].value) begin
            errors++;
            $error("context states at the end of the slice at item %0d: checksum %0d, expected %0d",
                   next_item, context_checksum(), items[next_item].value);
          end
          next_item++;
        end
      end else if (is_bin(next_item) && !chance(stall_percent)) begin
        int unsigned available;
        available = 0;
        while (available < GROUP && is_bin(next_item + available)) available++;
        lanes_offered = (random_lanes != 0) ? 1 + $urandom % available : available;
        in_valid      = 1'b1;
        in_count      = REG_LANE_CNT_W'(lanes_offered);
        for (int unsigned lane = 0; lane < GROUP; lane++) begin
          item_t item;
          item                           = items[next_item+((lane<lanes_offered)?lane : 0)];
          in_bins[lane].coding.kind      = (item.code == "T") ? KIND_TERMINATE : KIND_REGULAR;
          in_bins[lane].bin              = item.value[0];
          in_bins[lane].coding.ctx       = CTX_W'(item.ctx);
          in_bins[lane].tag.bypass_count = BYP_COUNT_W'(item.bypass);
          in_bins[lane].tag.mb_end       = item.mb_end[0];
        end
      end else begin
        in_valid = 1'b0;
      end
      in_taken = in_valid && in_ready;
      if (in_taken) next_item += 32'(in_count);

      if (!idle || in_valid || bypass_debt != 0) active_cycles++;
      if (u_dut.u_ctx.o_init_busy) init_cycles++;
    end

    repeat (4) @(negedge clk);
    if (!idle) $error("core not idle at the end");
    while (!miter_finished) @(negedge clk);
    $display("miter: %0d episodes of up to %0d bins against the one-bin reference", miter_episodes,
             MITER_BINS);

    // bins coded again after an abort are counted again
    $display("results checked: %0d regular, %0d terminate, with %0d bypass bins", regular_bins,
             terminate_bins, bypass_bins);
    $display("aborts: %0d, cycles of context init: %0d", aborts_done, init_cycles);
    $display("groups: %0d of 1, %0d of 2, %0d of 3, %0d of 4", groups_of[1], groups_of[2],
             groups_of[3], groups_of[4]);
    if (measure != 0) begin
      real per_group;
      real overall;
      per_group = real'(regular_bins + terminate_bins) / real'(group_cycles);
      overall   = real'(regular_bins + terminate_bins + bypass_bins) / real'(active_cycles);
      $display("regular and terminate bins per coding cycle: %0.3f", per_group);
      $display("all bins per cycle, bypass at up to %0d a cycle, slice init included: %0.3f",
               BYPASS_PER_CYCLE, overall);
      if (overall < 3.0) $error("below 3 bins per cycle");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
