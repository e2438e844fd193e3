module tb_cabac;
  import alr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned LONG_STALL_CYCLES = 300;
  localparam int unsigned HOLD_QUIET_CYCLES = 64;
  localparam int unsigned HOLD_STALL_LIMIT = 200_000;
  localparam int unsigned PAUSE_LIMIT = 64;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            flush = 1'b0;
  logic                            idle;
  logic                            busy;
  logic                            reg_valid = 1'b0;
  logic                            reg_ready;
  logic       [REG_LANE_CNT_W-1:0] reg_count = '0;
  reg_entry_t [     REG_LANES-1:0] reg_entries = '0;
  logic                            byp_valid = 1'b0;
  logic                            byp_ready;
  logic       [BYP_LANE_CNT_W-1:0] byp_count = '0;
  logic       [     BYP_LANES-1:0] byp_bins = '0;
  logic                            out_valid;
  logic                            out_ready = 1'b0;
  out_item_t                       out_item;
  logic                            bits_valid;
  mb_bits_t                        bits;
  logic                            verdict_valid;
  logic                            verdict_pcm;
  logic                            run_long;

  always #1 clk = !clk;

  // the coder runs on a clock gated by its own busy flag, as in the top level, so a busy flag
  // that drops while work is pending stops the coder and fails the comparison
  logic gated_clk;

  alr_clk_gate u_gate (
      .i_clk  (clk),
      .i_en   (busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (gated_clk)
  );

  alr_cabac u_dut (
      .i_clk          (gated_clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .o_idle         (idle),
      .o_busy         (busy),
      .i_reg_valid    (reg_valid),
      .o_reg_ready    (reg_ready),
      .i_reg_count    (reg_count),
      .i_reg_entries  (reg_entries),
      .i_byp_valid    (byp_valid),
      .o_byp_ready    (byp_ready),
      .i_byp_count    (byp_count),
      .i_byp_bins     (byp_bins),
      .o_out_valid    (out_valid),
      .i_out_ready    (out_ready),
      .o_out_item     (out_item),
      .o_bits_valid   (bits_valid),
      .o_bits         (bits),
      .o_verdict_valid(verdict_valid),
      .o_verdict_pcm  (verdict_pcm),
      .o_run_long     (run_long)
  );

  // bin trace
  slice_info_t trace_slice          [$];
  int          trace_abort          [$];
  int          reg_first            [$];
  int          byp_first            [$];
  reg_entry_t  reg_all              [$];
  bit          byp_all              [$];
  bit          reg_attempt          [$];

  // Aborted attempts, sent until their abort verdict and followed by the I_PCM form, and the
  // points after a macroblock above the safe weight where the driver waits for its verdict.
  int          attempt_reg_start    [$];
  int          attempt_reg_end      [$];
  int          attempt_byp_start    [$];
  int          attempt_byp_end      [$];
  int          attempt_verdict      [$];
  int          wait_reg             [$];
  int          wait_byp             [$];
  int          wait_verdict         [$];
  bit          attempt_run          [$];
  bit          wait_run             [$];
  int          run_long_checked = 0;
  int          verdict_count = 0;
  bit          verdict_history      [$];
  int          aborts_seen = 0;
  int          aborts_checked = 0;
  bit          in_attempt = 1'b0;

  // At a hold point the output drains and then stalls until the coder has stopped for want of
  // output space, so the output hold fills with what follows.
  int          hold_points          [$];
  bit          hold_request = 1'b0;
  int          hold_stalls = 0;

  // At a pause point both channels stop after the last bins of a macroblock, and its bit count
  // and mark must come out without the bins of the next one.
  int          pause_percent = 0;
  int          pause_reg            [$];
  int          pause_byp            [$];
  int          pause_records        [$];
  int          pauses_done = 0;
  int          byp_position = 0;
  int          pause_longest = 0;

  // expected output of the slices that are not cut
  slice_info_t expect_slice         [$];
  int          expect_data_first    [$];
  int          expect_data_count    [$];
  int          expect_bin_count     [$];
  byte         expect_bytes         [$];
  mb_bits_t    expect_bits          [$];
  int          expect_before        [$];
  int          bits_before          [$];
  out_item_t   expect_marks         [$];
  int          expect_mark_slice    [$];
  int          expect_mark_bytes    [$];

  int          stall_percent = 30;
  int          slice_count;
  int          slices_checked = 0;
  int          bits_checked = 0;
  int          marks_checked = 0;
  int          byte_index = 0;
  bit          in_slice_out = 1'b0;
  bit          discard = 1'b0;
  bit          abort_request = 1'b0;
  bit          abort_active = 1'b0;
  int          aborts_done = 0;
  int          abort_kind;
  longint      cycle = 0;
  longint      regular_sent = 0;
  longint      bypass_sent = 0;
  longint      busy_cycles = 0;
  longint      coding_cycles = 0;
  int          errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit [7:0] hex_byte(string text, int index);
    bit [7:0] value = 0;
    for (int i = 0; i < 2; i++) begin
      byte c = text[2*index+i];
      value = value << 4;
      if (c >= "0" && c <= "9") value |= 8'(c - "0");
      else value |= 8'(c - "a" + 10);
    end
    return value;
  endfunction

  task automatic read_trace(string path);
    int          fd;
    string       line;
    string       word;
    string       bypass_text;
    int          job;
    int          first_mb;
    int          qp;
    int          first_in_frame;
    int          last_in_frame;
    int          abort;
    int          ctx;
    int          bin;
    int          mb_end;
    int          count;
    slice_info_t slice;
    reg_entry_t  entry;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 1) continue;
      case (line[0])
        "S": begin
          void'($sscanf(
              line, "S %d %d %d %d %d %d", job, first_mb, qp, first_in_frame, last_in_frame, abort
          ));
          slice.job            = JOB_W'(job);
          slice.first_mb       = MB_ADDR_W'(first_mb);
          slice.slice_qp       = QP_W'(qp);
          slice.first_in_frame = 1'(first_in_frame);
          slice.last_in_frame  = 1'(last_in_frame);
          trace_slice.push_back(slice);
          trace_abort.push_back(abort);
          reg_first.push_back(reg_all.size());
          byp_first.push_back(byp_all.size());
          entry       = '0;
          entry.kind  = REG_SLICE_START;
          entry.slice = slice;
          reg_all.push_back(entry);
          reg_attempt.push_back(1'b0);
        end
        "h":     hold_points.push_back(reg_all.size());
        "a": begin
          attempt_reg_start.push_back(reg_all.size());
          attempt_byp_start.push_back(byp_all.size());
          in_attempt = 1'b1;
        end
        "z", "w": begin
          // alr_se marks the end of every macroblock whose verdict it awaits
          void'($sscanf(line, "%s %d %d", word, count, bin));
          reg_all[$].waited = 1'b1;
          if (line[0] == "z") begin
            attempt_reg_end.push_back(reg_all.size());
            attempt_byp_end.push_back(byp_all.size());
            attempt_verdict.push_back(count);
            attempt_run.push_back(1'(bin));
            in_attempt = 1'b0;
          end else begin
            wait_reg.push_back(reg_all.size());
            wait_byp.push_back(byp_all.size());
            wait_verdict.push_back(count);
            wait_run.push_back(1'(bin));
          end
        end
        "R", "T", "E", "P": begin
          void'($sscanf(line, "%s %d %d %d %d %s", word, ctx, bin, mb_end, count, bypass_text));
          entry = '0;
          case (line[0])
            "R": entry.kind = REG_BIN;
            "T": entry.kind = REG_TERMINATE;
            "P": entry.kind = REG_PCM;
            default: entry.kind = REG_SLICE_END;
          endcase
          if (line[0] == "P") entry.pcm = 8'(ctx);
          else entry.ctx = CTX_W'(ctx);
          entry.bin          = 1'(bin);
          entry.mb_end       = 1'(mb_end);
          entry.bypass_count = BYP_COUNT_W'(count);
          entry.slice        = slice;
          reg_all.push_back(entry);
          reg_attempt.push_back(in_attempt);
          for (int i = 0; i < count; i++) byp_all.push_back(bypass_text[i] == "1");
        end
        default: ;
      endcase
    end
    $fclose(fd);
    reg_first.push_back(reg_all.size());
    byp_first.push_back(byp_all.size());
    slice_count = trace_slice.size();
  endtask

  task automatic read_expect(string path);
    int          fd;
    string       line;
    string       word;
    string       hex;
    int          job;
    int          first_mb;
    int          qp;
    int          first_in_frame;
    int          last_in_frame;
    int          count;
    int          mb;
    longint      bytes;
    longint      tail;
    longint      mark_bins;
    slice_info_t slice;
    mb_bits_t    record;
    out_item_t   mark;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.substr(0, 1) == "SS") begin
        void'($sscanf(line, "SS %d %d %d %d %d", job, first_mb, qp, first_in_frame, last_in_frame));
        slice.job            = JOB_W'(job);
        slice.first_mb       = MB_ADDR_W'(first_mb);
        slice.slice_qp       = QP_W'(qp);
        slice.first_in_frame = 1'(first_in_frame);
        slice.last_in_frame  = 1'(last_in_frame);
        expect_slice.push_back(slice);
      end else if (line[0] == "M") begin
        void'($sscanf(line, "M %d %d %d", job, mb, count));
        record.job     = JOB_W'(job);
        record.mb_addr = MB_ADDR_W'(mb);
        record.bits    = MB_BITS_W'(count);
        expect_bits.push_back(record);
      end else if (line[0] == "K") begin
        void'($sscanf(line, "K %d %d %d %d %d", job, mb, bytes, tail, mark_bins));
        mark           = '0;
        mark.kind      = OUT_MB_MARK;
        mark.mb_addr   = MB_ADDR_W'(mb);
        mark.tail      = 32'(tail);
        mark.bin_count = 32'(mark_bins);
        expect_marks.push_back(mark);
        expect_mark_slice.push_back(expect_slice.size() - 1);
        expect_mark_bytes.push_back(int'(bytes));
      end else if (line.substr(0, 1) == "SE") begin
        void'($sscanf(
            line, "SE %d %d %d %d %d %d", job, first_mb, qp, first_in_frame, last_in_frame, count
        ));
        expect_bin_count.push_back(count);
      end else if (line[0] == "D") begin
        void'($sscanf(line, "D %d %s", count, hex));
        expect_data_first.push_back(expect_bytes.size());
        expect_data_count.push_back(count);
        for (int i = 0; i < count; i++) expect_bytes.push_back(hex_byte(hex, i));
      end
    end
    $fclose(fd);
  endtask

  // where each slice starts in the expected lists
  task automatic index_slices();
    int expected = 0;
    int bit_records = 0;
    int mbs;
    for (int s = 0; s < slice_count; s++) begin
      expect_before.push_back(expected);
      bits_before.push_back(bit_records);
      if (trace_abort[s] == 0) begin
        expected++;
        mbs = 0;
        for (int i = reg_first[s]; i < reg_first[s+1]; i++) begin
          if (reg_all[i].mb_end && !reg_attempt[i]) mbs++;
        end
        bit_records += mbs;
      end
    end
  endtask

  // pause points after macroblocks that are coded and neither withdrawn nor awaited
  task automatic place_pauses();
    int bypass = 0;
    int records;
    for (int s = 0; s < slice_count; s++) begin
      records = bits_before[s];
      for (int i = reg_first[s]; i < reg_first[s+1]; i++) begin
        bypass += int'(reg_all[i].bypass_count);
        if (trace_abort[s] != 0 || !reg_all[i].mb_end || reg_attempt[i]) continue;
        records++;
        if (i + 1 >= reg_first[s+1] || reg_all[i].waited || reg_attempt[i+1]) continue;
        if (!(reg_all[i+1].kind inside {REG_BIN, REG_TERMINATE})) continue;
        if ($urandom_range(99) >= pause_percent) continue;
        pause_reg.push_back(i + 1);
        pause_byp.push_back(bypass);
        pause_records.push_back(records);
      end
    end
  endtask

  // Holds the regular channel at a pause point until the bypass channel has sent the bins of
  // the macroblock. Until its bit count and mark are out, only cycles in which alr_nal could
  // take an item and none is offered are counted, so output stalls and the bytes of earlier
  // macroblocks in the hold do not count against the bound.
  task automatic pause_regular(int index);
    int waited = 0;
    if (pauses_done >= pause_reg.size() || pause_reg[pauses_done] != index) return;
    while (byp_position < pause_byp[pauses_done]) @(negedge clk);
    while (!(bits_checked >= pause_records[pauses_done]
        && marks_checked >= pause_records[pauses_done])) begin
      if (waited == PAUSE_LIMIT) begin
        fail($sformatf(
             "pause %0d: bit count %0d and mark not out after %0d idle output cycles, %0d counts and %0d marks out",
             pauses_done,
             pause_records[pauses_done],
             PAUSE_LIMIT,
             bits_checked,
             marks_checked
             ));
        break;
      end
      @(posedge clk);
      if (out_ready && !out_valid) waited++;
      @(negedge clk);
    end
    if (waited > pause_longest) pause_longest = waited;
    pauses_done++;
  endtask

  function automatic int next_abort_start(int index);
    for (int s = 0; s < slice_count; s++) begin
      if (trace_abort[s] != 0 && reg_first[s] >= index) return reg_first[s];
    end
    return reg_all.size();
  endfunction

  function automatic bit stopped();
    return flush || !rst_n;
  endfunction

  // inputs change on the falling edge only
  task automatic wait_previous(int s);
    while (!(slices_checked == expect_before[s] && bits_checked == bits_before[s])) begin
      @(posedge clk);
    end
    @(negedge clk);
  endtask

  task automatic gap(int percent);
    while ($urandom_range(99) < percent) @(negedge clk);
  endtask

  // the attempt holding a channel position whose abort verdict has arrived, or -1
  function automatic int aborted_attempt(int index, bit bypass);
    for (int i = 0; i < attempt_verdict.size(); i++) begin
      int first = bypass ? attempt_byp_start[i] : attempt_reg_start[i];
      int last = bypass ? attempt_byp_end[i] : attempt_reg_end[i];
      if (index >= first && index < last && verdict_count >= attempt_verdict[i]) return i;
    end
    return -1;
  endfunction

  // the next position at which a group must end
  function automatic int next_stop(int index, bit bypass);
    int stop = 1 << 30;
    for (int i = 0; i < attempt_verdict.size(); i++) begin
      int first = bypass ? attempt_byp_start[i] : attempt_reg_start[i];
      int last = bypass ? attempt_byp_end[i] : attempt_reg_end[i];
      if (first > index && first < stop) stop = first;
      if (last > index && last < stop) stop = last;
    end
    for (int i = 0; i < wait_verdict.size(); i++) begin
      int point = bypass ? wait_byp[i] : wait_reg[i];
      if (point > index && point < stop) stop = point;
    end
    for (int i = 0; i < pause_reg.size(); i++) begin
      int point = bypass ? pause_byp[i] : pause_reg[i];
      if (point > index && point < stop) stop = point;
    end
    return stop;
  endfunction

  // A macroblock with more than MB_RUN_SAFE outstanding bits in front of it must find the coder's
  // long-run flag set once its last entry has been taken, where alr_se decides to await it.
  function automatic void check_run_long();
    if (!run_long) fail("long-run flag clear after a macroblock behind a long outstanding run");
    run_long_checked++;
  endfunction

  // Skips the rest of an aborted attempt and holds the channel at the end of an attempt or of a
  // macroblock above the safe weight until its verdict has arrived.
  task automatic channel_marks(ref int index, input bit bypass, input int slice);
    int attempt = aborted_attempt(index, bypass);
    bit waited = 1'b0;
    if (attempt >= 0) index = bypass ? attempt_byp_end[attempt] : attempt_reg_end[attempt];
    for (int i = 0; i < attempt_verdict.size(); i++) begin
      // A slice without bypass bins starts at the bypass position where the one before it ended,
      // and the verdicts are counted again after a cut slice, so only this slice's attempts hold
      // the bypass channel.
      if (bypass && (attempt_reg_start[i] < reg_first[slice]
          || attempt_reg_start[i] >= reg_first[slice+1])) begin
        continue;
      end
      if (!bypass && attempt < 0 && attempt_run[i] && index == attempt_reg_end[i]) check_run_long();
      if (index == (bypass ? attempt_byp_end[i] : attempt_reg_end[i])) begin
        while (verdict_count < attempt_verdict[i]) @(posedge clk);
        waited = 1'b1;
        if (!bypass) begin
          if (!verdict_history[attempt_verdict[i]-1]) begin
            fail($sformatf(
                 "verdict %0d of an attempt above the limit is a commit", attempt_verdict[i]));
          end
          aborts_checked++;
        end
      end
    end
    for (int i = 0; i < wait_verdict.size(); i++) begin
      // bypass bins of the next macroblock go on before a commit, as alr_se sends them
      if (!bypass && wait_run[i] && index == wait_reg[i]) check_run_long();
      if (!bypass && index == wait_reg[i]) begin
        while (verdict_count < wait_verdict[i]) @(posedge clk);
        waited = 1'b1;
        if (verdict_history[wait_verdict[i]-1]) begin
          fail($sformatf("verdict %0d of a macroblock below the limit is an abort", wait_verdict[i]
               ));
        end
      end
    end
    if (waited) @(negedge clk);
  endtask

  // regular channel, groups of 1..4 that may run across slice boundaries
  task automatic drive_regular();
    int                         index = 0;
    int                         limit;
    int                         size;
    int                         sent;
    int                         cut;
    int                         s;
    int                         done_before;
    reg_entry_t [REG_LANES-1:0] group;
    while (index < reg_all.size()) begin
      s = 0;
      while (reg_first[s+1] <= index) s++;
      if (trace_abort[s] != 0 && index == reg_first[s]) begin
        wait_previous(s);
        discard = 1'b1;
        limit   = reg_first[s+1];
        cut     = reg_first[s] + 1 + $urandom_range(limit - reg_first[s] - 2);
      end else begin
        limit = next_abort_start(index + 1);
        cut   = -1;
      end
      while (index < limit) begin
        if (cut >= 0 && index >= cut) begin
          done_before   = aborts_done;
          abort_kind    = trace_abort[s];
          abort_request = 1'b1;
          wait (aborts_done > done_before);
          break;
        end
        channel_marks(index, 1'b0, s);
        if (index >= limit) break;
        pause_regular(index);
        if (hold_points.size() != 0 && index == hold_points[0]) begin
          void'(hold_points.pop_front());
          drain_output();
          hold_request = 1'b1;
          @(negedge clk);
        end
        gap(stall_percent / 3);

        // an abort verdict that arrived during the waits above ends the attempt here
        if (aborted_attempt(index, 1'b0) >= 0) continue;
        size = 1 + $urandom_range(REG_LANES - 1);
        if (index + size > limit) size = limit - index;
        if (cut >= 0 && index + size > cut) size = cut - index;
        if (index + size > next_stop(index, 1'b0)) size = next_stop(index, 1'b0) - index;
        group = '0;
        for (int i = 0; i < size; i++) group[i] = reg_all[index+i];
        reg_entries = group;
        reg_count   = REG_LANE_CNT_W'(size);
        reg_valid   = 1'b1;
        sent        = 0;
        forever begin
          @(posedge clk);
          if (stopped()) break;
          if (reg_ready) begin
            sent = 1;
            break;
          end
          if (aborted_attempt(index, 1'b0) >= 0) break;
        end
        @(negedge clk);
        reg_valid = 1'b0;
        if (aborted_attempt(index, 1'b0) >= 0) continue;
        if (!sent) fail("regular group refused by an abort outside a cut slice");
        index += size;
        regular_sent += size;
      end
      if (cut >= 0) index = reg_first[s+1];
    end
  endtask

  // bypass channel, groups of 1..8 inside one slice
  task automatic drive_bypass();
    int                   index;
    int                   limit;
    int                   size;
    bit                   sent;
    int                   done_before;
    logic [BYP_LANES-1:0] group;
    for (int s = 0; s < slice_count; s++) begin
      done_before = aborts_done;
      index       = byp_first[s];
      limit       = byp_first[s+1];
      if (trace_abort[s] != 0) wait_previous(s);
      while (index < limit) begin
        if (trace_abort[s] != 0 && (abort_request || abort_active)) break;
        channel_marks(index, 1'b1, s);
        if (index >= limit) break;
        byp_position = index;
        for (int i = 0; i < pause_byp.size(); i++) begin
          if (pause_byp[i] <= index) wait (pauses_done > i);
        end
        gap(stall_percent / 3);

        // an abort verdict that arrived during the waits above ends the attempt here
        if (aborted_attempt(index, 1'b1) >= 0) continue;
        size = 1 + $urandom_range(BYP_LANES - 1);
        if (index + size > limit) size = limit - index;
        if (index + size > next_stop(index, 1'b1)) size = next_stop(index, 1'b1) - index;
        group = '0;
        for (int i = 0; i < size; i++) group[i] = byp_all[index+i];
        byp_bins  = group;
        byp_count = BYP_LANE_CNT_W'(size);
        byp_valid = 1'b1;
        sent      = 1'b0;
        forever begin
          @(posedge clk);
          if (stopped()) break;
          if (byp_ready) begin
            sent = 1'b1;
            break;
          end
          if (aborted_attempt(index, 1'b1) >= 0) break;
        end
        @(negedge clk);
        byp_valid = 1'b0;
        if (aborted_attempt(index, 1'b1) >= 0) continue;
        if (!sent) break;
        index += size;
        bypass_sent += size;

        // The regular channel waits at a pause for this position. The slice end can come right
        // after the pause, and a cut slice that follows waits for this one, so it moves here.
        byp_position = index;
      end
      if (trace_abort[s] != 0) wait (aborts_done > done_before);
    end
  endtask

  // flush or reset in the middle of a slice
  task automatic run_aborts();
    int total = 0;
    for (int s = 0; s < slice_count; s++) if (trace_abort[s] != 0) total++;
    for (int n = 0; n < total; n++) begin
      wait (abort_request);
      repeat ($urandom_range(40)) @(negedge clk);
      abort_active = 1'b1;
      if (abort_kind == 1) begin
        flush = 1'b1;
        @(posedge clk);
        while (!idle) @(posedge clk);
        repeat (1 + $urandom_range(3)) @(posedge clk);
        @(negedge clk);
        flush = 1'b0;
      end else begin
        rst_n = 1'b0;
        repeat (2 + $urandom_range(4)) @(negedge clk);
        rst_n = 1'b1;
      end
      // the drivers offer their next group in the first cycle after the abort
      verdict_count = 0;
      verdict_history.delete();
      discard       = 1'b0;
      abort_request = 1'b0;
      abort_active  = 1'b0;
      aborts_done++;
      @(posedge clk);
      if (!idle) fail("not idle after the abort");
    end
  endtask

  task automatic drain_output();
    int quiet = 0;
    while (quiet < HOLD_QUIET_CYCLES) begin
      @(negedge clk);
      quiet = out_valid ? 0 : quiet + 1;
    end
  endtask

  task automatic hold_stall();
    int     quiet = 0;
    longint start = cycle;
    out_ready = 1'b0;
    while (quiet < HOLD_QUIET_CYCLES && cycle - start < HOLD_STALL_LIMIT) begin
      @(negedge clk);
      quiet = busy ? 0 : quiet + 1;
    end
    hold_stalls++;
    $display("output held for %0d cycles, then %0d words in the hold, %0d of them committed",
             cycle - start, u_dut.u_hold.u_hold_cover.used, u_dut.u_hold.u_hold_cover.committed);
    hold_request = 1'b0;
  endtask

  // output ready with random and long stalls
  task automatic drive_output();
    forever begin
      @(negedge clk);
      if (hold_request) hold_stall();
      if ($urandom_range(999) == 0) begin
        out_ready = 1'b0;
        repeat (LONG_STALL_CYCLES) @(negedge clk);
      end
      out_ready = $urandom_range(99) >= stall_percent;
    end
  endtask

  // data byte K(j) is the first byte after the mark
  task automatic check_mark(out_item_t item, int slice);
    out_item_t expected;
    if (marks_checked >= expect_marks.size() || expect_mark_slice[marks_checked] != slice) begin
      fail($sformatf("slice %0d: unexpected mark of macroblock %0d", slice, item.mb_addr));
      return;
    end
    expected = expect_marks[marks_checked];
    if (item.mb_addr != expected.mb_addr || byte_index != expect_mark_bytes[marks_checked]
        || item.tail != expected.tail || item.bin_count != expected.bin_count) begin
      fail($sformatf(
           "mark %0d: mb %0d after %0d bytes, tail %0d, %0d bins, expected mb %0d after %0d bytes, tail %0d, %0d bins",
           marks_checked,
           item.mb_addr,
           byte_index,
           item.tail,
           item.bin_count,
           expected.mb_addr,
           expect_mark_bytes[marks_checked],
           expected.tail,
           expected.bin_count
           ));
    end
    marks_checked++;
  endtask

  task automatic check_item(out_item_t item);
    int slice = slices_checked;
    if (discard) return;
    if (slice >= expect_slice.size()) begin
      fail($sformatf("item of kind %0d after the last slice", item.kind));
      return;
    end
    case (item.kind)
      OUT_SLICE_START: begin
        if (in_slice_out) fail("slice start inside a slice");
        if (item.slice != expect_slice[slice]) begin
          fail($sformatf(
               "slice %0d start info %h, expected %h", slice, item.slice, expect_slice[slice]));
        end
        in_slice_out = 1'b1;
        byte_index   = 0;
      end
      OUT_DATA, OUT_MB_MARK: begin
        if (!in_slice_out) fail("data outside a slice");
        if ((item.kind == OUT_DATA) && (item.count == 0 || item.count > 2))
          fail($sformatf("data item of %0d bytes", item.count));
        if (item.count > 2) fail($sformatf("mark item of %0d bytes", item.count));
        for (int i = 0; i < int'(item.count); i++) begin
          if (byte_index >= expect_data_count[slice]) begin
            fail($sformatf(
                 "slice %0d: byte %0d beyond the %0d expected",
                 slice,
                 byte_index,
                 expect_data_count[slice]
                 ));
          end else if (item.data[i] != expect_bytes[expect_data_first[slice]+byte_index]) begin
            fail($sformatf(
                 "slice %0d byte %0d: %02h, expected %02h",
                 slice,
                 byte_index,
                 item.data[i],
                 expect_bytes[expect_data_first[slice]+byte_index]
                 ));
          end
          byte_index++;
        end
        if (item.kind == OUT_MB_MARK) check_mark(item, slice);
      end
      OUT_SLICE_END: begin
        if (!in_slice_out) fail("slice end outside a slice");
        if (byte_index != expect_data_count[slice]) begin
          fail($sformatf(
               "slice %0d ended after %0d bytes, expected %0d",
               slice,
               byte_index,
               expect_data_count[slice]
               ));
        end
        if (item.slice != expect_slice[slice]) fail($sformatf("slice %0d end info", slice));
        if (marks_checked < expect_marks.size() && expect_mark_slice[marks_checked] == slice) begin
          fail($sformatf(
               "slice %0d ended before the mark of macroblock %0d",
               slice,
               expect_marks[marks_checked].mb_addr
               ));
        end
        if (item.bin_count != 32'(expect_bin_count[slice])) begin
          fail($sformatf(
               "slice %0d: %0d bins, expected %0d", slice, item.bin_count, expect_bin_count[slice]
               ));
        end
        in_slice_out = 1'b0;
        slices_checked++;
      end
      default: fail($sformatf("item kind %0d", item.kind));
    endcase
  endtask

  task automatic monitor();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        in_slice_out = 1'b0;
        continue;
      end
      cycle++;
      if (busy) busy_cycles++;
      if (out_valid && out_ready) check_item(out_item);
      if (verdict_valid && !flush) begin
        verdict_count++;
        verdict_history.push_back(verdict_pcm);
        if (verdict_pcm) aborts_seen++;
      end
      if (flush) in_slice_out = 1'b0;
      if (bits_valid && !discard) begin
        if (bits_checked >= expect_bits.size()) begin
          fail("unexpected bit count");
        end else begin
          if (bits != expect_bits[bits_checked]) begin
            fail($sformatf(
                 "bits record %0d: job %0d mb %0d bits %0d, expected job %0d mb %0d bits %0d",
                 bits_checked,
                 bits.job,
                 bits.mb_addr,
                 bits.bits,
                 expect_bits[bits_checked].job,
                 expect_bits[bits_checked].mb_addr,
                 expect_bits[bits_checked].bits
                 ));
          end
          bits_checked++;
        end
      end
    end
  endtask

  // Bypass order at the merge: every run continues the bypass stream, a regular bin follows
  // only once the bypass bins of the bin before it are out, and the lanes of a group leave
  // once each, in order. The segment is checked against the group held when it was issued.
  bit                    merge_stream           [$];
  alr_cabac_pkg::coded_t merge_group;
  int                    merge_owed = 0;
  int                    merge_lane = 0;
  int                    order_errors = 0;
  longint                merge_bins_checked = 0;

  function automatic void order_fail(string message);
    order_errors++;
    fail({"bypass order: ", message});
  endfunction

  task automatic check_merge_order();
    alr_cabac_pkg::segment_t seg;
    forever begin
      @(posedge gated_clk);
      if (!rst_n || flush || u_dut.restore) begin
        merge_stream.delete();
        merge_owed = 0;
        merge_lane = 0;
      end else begin
        if (u_dut.u_merge.o_seg_valid && (u_dut.u_merge.o_seg.kind == alr_cabac_pkg::SEG_BINS)) begin
          seg = u_dut.u_merge.o_seg;
          for (int run = 0; run <= REG_LANES; run++) begin
            int length = int'(seg.run_length[run]);
            if (run > 0) begin
              int lane = run - 1;
              if (seg.slot_valid[lane]) begin
                if (merge_owed != 0)
                  order_fail($sformatf("lane %0d with %0d bins owed", lane, merge_owed));
                if (lane != merge_lane)
                  order_fail($sformatf("lane %0d, expected %0d", lane, merge_lane));
                merge_owed = int'(merge_group.results[lane].tag.bypass_count);
                merge_lane++;
              end else if (length != 0) begin
                order_fail($sformatf("run after the empty lane %0d", lane));
              end
            end
            if (length > merge_owed)
              order_fail($sformatf("run of %0d, %0d owed", length, merge_owed));
            merge_owed -= length;
            for (int index = 0; index < length; index++) begin
              if (merge_stream.size() == 0) begin
                order_fail("run beyond the bypass bins received");
              end else if (seg.run_bins[run][length-1-index] != merge_stream.pop_front()) begin
                order_fail($sformatf("run %0d bin %0d out of order", run, index));
              end
              merge_bins_checked++;
            end
          end
          if (merge_owed == 0 && merge_lane == int'(merge_group.count)) merge_lane = 0;
        end
        if (u_dut.u_merge.o_byp_pop) begin
          for (int lane = 0; lane < int'(u_dut.u_merge.i_byp_count); lane++) begin
            merge_stream.push_back(u_dut.u_merge.i_byp_bins[lane]);
          end
        end
        merge_group = u_dut.u_merge.i_coded;
      end
    end
  endtask

  a_bypass_order :
  assert property (@(posedge clk) order_errors == 0)
  else $error("bypass bins left the merge out of order");

  // Runs into stage 1: each transfer takes the bins of the oldest regular group from where the
  // last one stopped, up to the next slice token, through the bin with mb_end, or to the end of
  // the group. The groups are those the driver had accepted since the last flush, reset or abort.
  reg_entry_t [REG_LANES-1:0] run_groups           [$];
  int                         run_group_counts     [$];
  int                         run_index = 0;
  longint                     runs_checked = 0;
  longint                     run_bins_checked = 0;

  // a terminate bin has no context
  function automatic bit lane_matches(alr_cabac_hpc_pkg::hpc_bin_t lane, reg_entry_t entry);
    bit terminate = entry.kind == REG_TERMINATE;
    return (lane.bin == entry.bin) && (lane.tag.mb_end == entry.mb_end)
        && (lane.tag.bypass_count == entry.bypass_count)
        && ((lane.coding.kind == alr_cabac_hpc_pkg::KIND_TERMINATE) == terminate)
        && (terminate || (lane.coding.ctx == entry.ctx));
  endfunction

  task automatic check_stage1_runs();
    reg_entry_t entry;
    int         expected;
    bit         same;
    forever begin
      @(posedge gated_clk);
      if (!rst_n || flush || u_dut.restore) begin
        run_groups.delete();
        run_group_counts.delete();
        run_index = 0;
        continue;
      end

      // a group sent in this cycle can go into stage 1 in the same cycle
      if (reg_valid && reg_ready) begin
        run_groups.push_back(reg_entries);
        run_group_counts.push_back(int'(reg_count));
      end

      if (u_dut.bin_valid && u_dut.bin_ready) begin
        // slice tokens leave on their own
        while (run_groups.size() != 0) begin
          if (run_index >= run_group_counts[0]) begin
            void'(run_groups.pop_front());
            void'(run_group_counts.pop_front());
            run_index = 0;
          end else if (!(run_groups[0][run_index].kind inside {REG_BIN, REG_TERMINATE})) begin
            run_index++;
          end else begin
            break;
          end
        end
        if (run_groups.size() == 0) begin
          fail("bins taken into stage 1 beyond the groups sent");
        end else begin
          expected = 0;
          while (run_index + expected < run_group_counts[0]) begin
            entry = run_groups[0][run_index+expected];
            if (!(entry.kind inside {REG_BIN, REG_TERMINATE})) break;
            expected++;
            if (entry.mb_end) break;
          end
          same = int'(u_dut.bin_count) == expected;
          for (int lane = 0; lane < expected; lane++) begin
            same &= lane_matches(u_dut.lane_bins[lane], run_groups[0][run_index+lane]);
          end
          if (!same) begin
            fail($sformatf(
                 "run %0d into stage 1 differs: %0d bins, expected %0d from entry %0d of a group of %0d",
                 runs_checked,
                 u_dut.bin_count,
                 expected,
                 run_index,
                 run_group_counts[0]
                 ));
          end
          run_index += expected;
          run_bins_checked += expected;
          runs_checked++;
        end
      end
    end
  endtask

  // cycles with bins in the coder or offered to it, and those held by the output or short of
  // bypass bins
  longint active_cycles = 0;
  longint stalled_cycles = 0;
  longint starved_cycles = 0;
  longint bins_coded = 0;

  task automatic count_coding();
    forever begin
      @(posedge clk);
      if (u_dut.seg_valid) coding_cycles++;
      if (rst_n && !flush) begin
        if (!idle || reg_valid || byp_valid) active_cycles++;
        if (out_valid && !out_ready) stalled_cycles++;
        if (u_dut.coded_valid && !u_dut.u_merge.progress) starved_cycles++;
        if (u_dut.seg_valid && (u_dut.seg.kind == alr_cabac_pkg::SEG_BINS)) begin
          bins_coded += longint'(u_dut.seg.bin_total);
        end
      end
    end
  endtask

  // the hold full of committed words, and full with some not committed
  task automatic check_hold_cover();
    int unsigned committed = u_dut.u_hold.u_hold_cover.full_committed_count;
    int unsigned open = u_dut.u_hold.u_hold_cover.full_open_count;
    $display(
        "%0d output stalls at hold slices, hold full %0d times committed and %0d times with words not committed, at most %0d words in use",
        hold_stalls, committed, open, u_dut.u_hold.u_hold_cover.most_used);
    if (committed == 0) fail("the hold was never full of committed words");
    if (open == 0) fail("the hold was never full with words not committed");
  endtask

  // A variant that sets front_cover requires every step of the head register, except the ones
  // it names in front_skip_NAME because its own seed does not reach them.
  task automatic require_front(string name, int unsigned count, string message);
    if ($test$plusargs("front_cover") && !$test$plusargs({"front_skip_", name}) && count == 0) begin
      fail(message);
    end
  endtask

  // every step of the front's head register
  task automatic check_front_cover();
    int unsigned offer_finished = u_dut.u_front.u_front_cover.offer_finished_count;
    int unsigned offer_kept_part = u_dut.u_front.u_front_cover.offer_kept_part_count;
    int unsigned offer_kept_whole = u_dut.u_front.u_front_cover.offer_kept_whole_count;
    int unsigned head_fifo_load = u_dut.u_front.u_front_cover.head_fifo_load_count;
    int unsigned head_offer_load = u_dut.u_front.u_front_cover.head_offer_load_count;
    int unsigned head_emptied = u_dut.u_front.u_front_cover.head_emptied_count;
    int unsigned head_shifted = u_dut.u_front.u_front_cover.head_shifted_count;
    int unsigned token_head = u_dut.u_front.u_front_cover.token_head_count;
    int unsigned token_offer = u_dut.u_front.u_front_cover.token_offer_count;
    int unsigned fifo_full = u_dut.u_front.u_front_cover.fifo_full_count;
    $display("%0d offered groups finished in their own cycle, %0d kept in part, %0d kept whole",
             offer_finished, offer_kept_part, offer_kept_whole);
    $display(
        "head group finished %0d times with a FIFO load, %0d with an offered load, %0d with nothing to load, and shifted %0d times",
        head_fifo_load, head_offer_load, head_emptied, head_shifted);
    $display(
        "%0d tokens taken from the head and %0d from an offered group, regular FIFO full %0d times behind a head group, at most %0d groups queued",
        token_head, token_offer, fifo_full, u_dut.u_front.u_front_cover.most_queued);
    require_front("offer_finished", offer_finished, "no offered group finished in its own cycle");
    require_front("offer_kept_part", offer_kept_part, "no offered group kept in part");
    require_front("offer_kept_whole", offer_kept_whole,
                  "no offered group kept whole behind stage 1");
    require_front("head_fifo_load", head_fifo_load, "the head never loaded from the FIFO");
    require_front("head_offer_load", head_offer_load, "the head never loaded an offered group");
    require_front("head_emptied", head_emptied, "the head never emptied");
    require_front("head_shifted", head_shifted, "the head was never shifted");
    require_front("token_head", token_head, "no token taken from the head");
    require_front("token_offer", token_offer, "no token taken from an offered group");
    require_front("fifo_full", fifo_full, "the regular FIFO was never full behind a head group");
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("build=%s", dir)) dir = ".";
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("pause=%d", pause_percent));
    read_trace({dir, "/trace.txt"});
    read_expect({dir, "/expect.txt"});
    index_slices();
    place_pauses();
    $display("trace: %0d slices, %0d regular entries, %0d bypass bins, %0d expected bytes",
             slice_count, reg_all.size(), byp_all.size(), expect_bytes.size());

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_regular();
      drive_bypass();
      run_aborts();
      drive_output();
      monitor();
      count_coding();
      check_merge_order();
      check_stage1_runs();
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: %0d of %0d slices after %0d cycles", slices_checked,
               expect_slice.size(), WATCHDOG_CYCLES);
      end
    join_none

    wait (slices_checked == expect_slice.size() && bits_checked == expect_bits.size()
        && marks_checked == expect_marks.size());
    repeat (20) @(posedge clk);
    if (!idle) fail("not idle at the end");
    if (in_slice_out) fail("slice left open");
    if (aborts_checked != attempt_verdict.size() || aborts_seen != attempt_verdict.size()) begin
      fail($sformatf(
           "%0d aborts seen and %0d checked, %0d expected",
           aborts_seen,
           aborts_checked,
           attempt_verdict.size()
           ));
    end
    if ($test$plusargs("hold_full")) check_hold_cover();
    check_front_cover();
    if (pause_percent != 0) begin
      $display(
          "%0d pauses after a macroblock, bit count and mark out within %0d idle output cycles",
          pauses_done, pause_longest);
      if (pauses_done != pause_reg.size() || pauses_done == 0) begin
        fail($sformatf("%0d of %0d pauses passed", pauses_done, pause_reg.size()));
      end
    end
    $display("%0d macroblocks aborted and sent again as I_PCM", aborts_checked);
    $display("%0d macroblocks behind a long outstanding run found the long-run flag set",
             run_long_checked);
    $display("%0d regular entries and %0d bypass bins sent, %0d cycles, %0d busy, %0d issuing",
             regular_sent, bypass_sent, cycle, busy_cycles, coding_cycles);
    $display("%0d bypass bins checked in order at the merge, %0d macroblock marks checked",
             merge_bins_checked, marks_checked);
    $display("%0d runs of %0d bins into stage 1 checked against the groups sent", runs_checked,
             run_bins_checked);
    if (runs_checked == 0) fail("no run into stage 1 checked");
    $display(
        "%0d bins in %0d active cycles (%0.2f per cycle), %0d cycles held by the output, %0d short of bypass bins",
        bins_coded, active_cycles, real'(bins_coded) / real'(active_cycles), stalled_cycles,
        starved_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
