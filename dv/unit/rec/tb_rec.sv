module tb_rec;
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_rec_pkg::*;

  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned LAST_STAGE = 6;

  typedef struct {
    bit       commit_op;
    int       blk;
    bit       final_run;
    int       cand;
    int       mode;
    blk_pix_t src;
    blk_pix_t pred;
    blk_pix_t recon;
  } op_t;

  typedef struct {
    int    blk;
    bit    nonzero;
    int    levels[64];
    pix8_t right;
    pix8_t bottom;
  } commit_t;

  typedef struct {
    bit                i16;
    bit                zero;
    int                qp;
    int                tag;
    int                slot;
    int                addr;
    op_t               ops[$];
    commit_t           commits[$];
    logic [WORD_W-1:0] line;
    nbr_syntax_t       syntax;
  } mb_t;

  typedef struct {
    int                     slot;
    int                     word;
    logic [COEF_WORD_W-1:0] data;
    pix8_t                  row;
  } word_t;

  logic                          clk;
  logic                          gated_clk;
  logic                          rst_n;
  logic                          flush;

  logic                          blk_valid;
  logic                          blk_ready;
  rec_blk_t                      blk;
  logic                          done_valid;
  rec_done_t                     done;
  logic                          coef_wr_valid;
  logic        [COEF_SLOT_W-1:0] coef_wr_slot;
  logic        [            4:0] coef_wr_word;
  logic        [COEF_WORD_W-1:0] coef_wr_data;
  logic                          recon_wr_valid;
  logic        [COEF_SLOT_W-1:0] recon_wr_slot;
  logic        [            3:0] recon_wr_row;
  logic        [ LINE_BYTES-1:0] recon_wr_mask;
  logic        [     WORD_W-1:0] recon_wr_data;
  logic                          nbr_wr_valid;
  logic                          nbr_wr_ready;
  nbr_wr_req_t                   nbr_wr_req;
  logic        [     WORD_W-1:0] nbr_wr_data;
  nbr_syntax_t                   nbr_wr_syntax;
  logic                          idle;
  logic                          busy;

  mb_t                           mbs               [          $];
  blk_pix_t                      expect_recon      [2**RUN_ID_W];
  bit                            expect_recon_valid[2**RUN_ID_W];
  commit_t                       expect_commit     [          $];
  int                            expect_commit_tag [          $];
  word_t                         expect_word       [          $];
  mb_t                           expect_nbr        [          $];
  int                            expect_written    [          $];
  int                            run_count;
  int                            commits_seen;
  int                            runs_checked;
  int                            words_seen;
  int                            rows_seen;
  int                            errors;
  int                            idle_cycles;
  int                            stall_cycles;
  longint                        cycle;
  longint                        busy_cycles;
  longint                        last_progress;
  time                           accepted_at;
  bit                            recon_pending;
  bit                            paced;
  int                            paced_waits;
  int                            latency_checked;
  int                            recon_id;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  alr_clk_gate u_gate (
      .i_clk  (clk),
      .i_en   (busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (gated_clk)
  );

  alr_rec dut (
      .i_clk           (gated_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .o_idle          (idle),
      .o_busy          (busy),
      .i_blk_valid     (blk_valid),
      .o_blk_ready     (blk_ready),
      .i_blk           (blk),
      .o_done_valid    (done_valid),
      .o_done          (done),
      .o_coef_wr_valid (coef_wr_valid),
      .o_coef_wr_slot  (coef_wr_slot),
      .o_coef_wr_word  (coef_wr_word),
      .o_coef_wr_data  (coef_wr_data),
      .o_recon_wr_valid(recon_wr_valid),
      .o_recon_wr_slot (recon_wr_slot),
      .o_recon_wr_row  (recon_wr_row),
      .o_recon_wr_mask (recon_wr_mask),
      .o_recon_wr_data (recon_wr_data),
      .o_nbr_wr_valid  (nbr_wr_valid),
      .i_nbr_wr_ready  (nbr_wr_ready),
      .o_nbr_wr_req    (nbr_wr_req),
      .o_nbr_wr_data   (nbr_wr_data),
      .o_nbr_wr_syntax (nbr_wr_syntax)
  );

  // vectors
  function automatic void read_block(int fd, output blk_pix_t pix);
    int value;
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        void'($fscanf(fd, "%d", value));
        pix[y][x] = PIX_W'(value);
      end
    end
  endfunction

  task automatic load_vectors();
    int    fd;
    string kind;
    int    value;
    int    ranks [4];
    mb_t   mb;
    fd = $fopen("rec_vectors.txt", "r");
    if (fd == 0) $fatal(1, "rec_vectors.txt missing");
    forever begin
      void'($fscanf(fd, "%s", kind));
      if (kind == "E") break;
      if (kind == "M") begin
        mb.line   = '0;
        mb.syntax = '0;
        mb.ops.delete();
        mb.commits.delete();
        void'($fscanf(fd, "%d %d %d %d %d %d", mb.i16, mb.qp, mb.tag, mb.slot, mb.addr, mb.zero));
        ranks = '{default: 0};
      end else if (kind == "R") begin
        op_t op;
        op.commit_op = 1'b0;
        void'($fscanf(fd, "%d %d %d", op.blk, op.final_run, op.mode));
        // odd macroblocks give the runs of a block ranks 0 to 3, as the loop does, and even ones
        // repeat rank 0, so a later run replaces an earlier one
        op.cand = (mb.addr % 2 == 1) ? ranks[op.blk] % 4 : 0;
        ranks[op.blk]++;
        read_block(fd, op.src);
        read_block(fd, op.pred);
        read_block(fd, op.recon);
        mb.ops.push_back(op);
      end else if (kind == "C") begin
        op_t op;
        op.commit_op = 1'b1;
        op.final_run = 1'b0;
        op.mode      = 0;
        op.src       = '0;
        op.pred      = '0;
        op.recon     = '0;
        void'($fscanf(fd, "%d", op.blk));
        op.cand = (mb.addr % 2 == 1) ? (ranks[op.blk] - 1) % 4 : 0;
        mb.ops.push_back(op);
      end else if (kind == "W") begin
        commit_t entry;
        void'($fscanf(fd, "%d %d", entry.blk, entry.nonzero));
        for (int k = 0; k < 64; k++) void'($fscanf(fd, "%d", entry.levels[k]));
        for (int k = 0; k < 8; k++) begin
          void'($fscanf(fd, "%d", value));
          entry.right[k] = PIX_W'(value);
        end
        for (int k = 0; k < 8; k++) begin
          void'($fscanf(fd, "%d", value));
          entry.bottom[k] = PIX_W'(value);
        end
        mb.commits.push_back(entry);
      end else if (kind == "N") begin
        int i8x8, mode2, mode3;
        void'($fscanf(fd, "%d %d %d", i8x8, mode2, mode3));
        mb.syntax = '{i8x8: 1'(i8x8), mode2: 4'(mode2), mode3: 4'(mode3)};
        for (int x = 0; x < 16; x++) begin
          void'($fscanf(fd, "%d", value));
          mb.line[8*x+:8] = PIX_W'(value);
        end
        mbs.push_back(mb);
      end else begin
        $fatal(1, "bad vector token %s", kind);
      end
    end
    $fclose(fd);
  endtask

  function automatic void clear_expectations();
    expect_commit.delete();
    expect_commit_tag.delete();
    expect_word.delete();
    expect_nbr.delete();
    expect_written.delete();
    for (int id = 0; id < 2 ** RUN_ID_W; id++) expect_recon_valid[id] = 1'b0;
    run_count = 0;
  endfunction

  function automatic void expect_mb(mb_t mb);
    // an Intra 16x16 macroblock commits its right column first
    if (mb.i16) begin
      commit_t ordered[$];
      foreach (alr_rec_pkg::QUAD_ORDER[k]) begin
        foreach (mb.commits[index]) begin
          if (mb.commits[index].blk == int'(alr_rec_pkg::QUAD_ORDER[k])) begin
            ordered.push_back(mb.commits[index]);
          end
        end
      end
      mb.commits = ordered;
    end
    foreach (mb.commits[index]) begin
      blk_pix_t winner;
      // the last run of a block is its winner
      foreach (mb.ops[op]) begin
        if (!mb.ops[op].commit_op && mb.ops[op].blk == mb.commits[index].blk) begin
          winner = mb.ops[op].recon;
        end
      end
      expect_commit.push_back(mb.commits[index]);
      expect_commit_tag.push_back(mb.tag);
      for (int word = 0; word < 8; word++) begin
        word_t entry;
        entry.slot = mb.slot;
        entry.word = 8 * mb.commits[index].blk + word;
        entry.row  = winner[word];
        for (int lane = 0; lane < 8; lane++) begin
          entry.data[16*lane+:16] = 16'(mb.commits[index].levels[8*word+lane]);
        end
        expect_word.push_back(entry);
      end
    end
    expect_nbr.push_back(mb);
    expect_written.push_back(mb.tag);
  endfunction

  task automatic drive_idle();
    blk_valid = 1'b0;
    blk       = 'x;
  endtask

  // feed one operation and wait for its acceptance
  task automatic send(mb_t mb, op_t op);
    blk_valid     = 1'b1;
    blk           = '0;
    blk.op        = op.commit_op ? REC_COMMIT : REC_RUN;
    blk.final_run = op.final_run;
    blk.cand      = 2'(op.cand);
    blk.tag       = TAG_W'(mb.tag);
    blk.blk       = 2'(op.blk);
    blk.i16       = mb.i16;
    blk.zero      = mb.zero;
    blk.mode      = I8_MODE_W'(op.mode);
    blk.qp        = QP_W'(mb.qp);
    blk.slot      = COEF_SLOT_W'(mb.slot);
    blk.nbr.addr  = MB_ADDR_W'(mb.addr);
    blk.nbr.col   = MB_X_W'(mb.addr);
    blk.src       = op.src;
    blk.pred      = op.pred;
    forever begin
      @(posedge clk);
      if (blk_ready) break;
    end
    accepted_at = $time;
    if (!op.commit_op) begin
      expect_recon[run_count%(2**RUN_ID_W)]       = op.recon;
      expect_recon_valid[run_count%(2**RUN_ID_W)] = 1'b1;
      run_count++;
    end
    @(negedge clk);
    drive_idle();
  endtask

  task automatic gap(int limit);
    int cycles = $urandom_range(limit, 0);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_drained();
    int guard = 0;
    while (!(idle && expect_word.size() == 0 && expect_nbr.size() == 0)) begin
      @(negedge clk);
      guard++;
      if (guard > WATCHDOG) $fatal(1, "drain timed out");
    end
  endtask

  // checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (busy) busy_cycles <= busy_cycles + 1;
    if (!rst_n || flush) recon_pending = 1'b0;
    if (rst_n && !flush) begin
      // a run's reconstruction is checked in its first cycle in the output stage
      if (recon_pending) begin
        if (!expect_recon_valid[recon_id]) begin
          $error("reconstruction of unknown run %0d", recon_id);
          errors++;
        end else if (dut.inv_recon !== expect_recon[recon_id]) begin
          for (int y = 0; y < 8; y++) begin
            $display("  row %0d dut %h expected %h", y, dut.inv_recon[y],
                     expect_recon[recon_id][y]);
          end
          $error("run %0d reconstruction mismatch", recon_id);
          errors++;
        end
        runs_checked++;
      end
      recon_pending = dut.adv && dut.valid_r[LAST_STAGE-1];
      recon_id      = int'(dut.meta_r[LAST_STAGE-1].id);
      if (coef_wr_valid) begin
        word_t entry;
        if (expect_word.size() == 0) begin
          $error("unexpected coefficient write slot %0d word %0d", coef_wr_slot, coef_wr_word);
          errors++;
        end else begin
          entry = expect_word.pop_front();
          if (coef_wr_slot != COEF_SLOT_W'(entry.slot) || coef_wr_word != 5'(entry.word)
              || coef_wr_data !== entry.data) begin
            $error(
                "coefficient write slot %0d word %0d data %h, expected slot %0d word %0d data %h",
                coef_wr_slot, coef_wr_word, coef_wr_data, entry.slot, entry.word, entry.data);
            errors++;
          end
          if (!recon_wr_valid || recon_wr_slot != COEF_SLOT_W'(entry.slot)
              || recon_wr_row != 4'(8 * (entry.word / 16) + entry.word % 8)
              || recon_wr_mask != ((entry.word / 8) % 2 == 1 ? 16'hff00 : 16'h00ff)
              || recon_wr_data !== {entry.row, entry.row}) begin
            $error(
                "reconstruction write %0d slot %0d row %0d mask %h data %h, expected slot %0d row %h",
                recon_wr_valid, recon_wr_slot, recon_wr_row, recon_wr_mask, recon_wr_data,
                entry.slot, entry.row);
            errors++;
          end
        end
        words_seen++;
        last_progress <= cycle;
      end
      if (recon_wr_valid) begin
        if (!coef_wr_valid) begin
          $error("reconstruction write without a coefficient word");
          errors++;
        end
        rows_seen++;
      end
      if (done_valid && done.commit) begin
        commit_t entry;
        int      tag;
        if (expect_commit.size() == 0) begin
          $error("unexpected commit");
          errors++;
        end else begin
          entry = expect_commit.pop_front();
          tag   = expect_commit_tag.pop_front();
          if (done.blk != 2'(entry.blk) || done.tag != TAG_W'(tag) || done.nonzero != entry.nonzero
              || done.right !== entry.right || done.bottom !== entry.bottom) begin
            $error(
                "commit blk %0d tag %0d nonzero %0d right %h bottom %h, expected %0d %0d %0d %h %h",
                done.blk, done.tag, done.nonzero, done.right, done.bottom, entry.blk, tag,
                entry.nonzero, entry.right, entry.bottom);
            errors++;
          end
        end
        commits_seen++;
      end
      if (done_valid && done.written) begin
        if (expect_written.size() == 0 || done.written_tag != TAG_W'(expect_written[0])) begin
          $error("unexpected written report for tag %0d", done.written_tag);
          errors++;
        end else begin
          void'(expect_written.pop_front());
        end
      end
      if (nbr_wr_valid && nbr_wr_ready) begin
        mb_t mb;
        if (expect_nbr.size() == 0) begin
          $error("unexpected top-line commit");
          errors++;
        end else begin
          mb = expect_nbr.pop_front();
          if (nbr_wr_req.addr != MB_ADDR_W'(mb.addr) || nbr_wr_data !== mb.line
              || nbr_wr_syntax.i8x8 != mb.syntax.i8x8
              || (mb.syntax.i8x8 && nbr_wr_syntax != mb.syntax)) begin
            $error("top-line commit addr %0d data %h syntax %h, expected %0d %h %h",
                   nbr_wr_req.addr, nbr_wr_data, nbr_wr_syntax, mb.addr, mb.line, mb.syntax);
            errors++;
          end
        end
      end
      if (blk_valid && !blk_ready) stall_cycles++;
      if (paced && dut.out_wait) paced_waits++;
      if (cycle - last_progress > WATCHDOG) $fatal(1, "watchdog: no coefficient write");
    end
  end

  // top-line back-pressure
  always @(negedge clk) begin
    nbr_wr_ready <= paced || ($urandom_range(99, 0) < 70);
  end

  // cycles from the acceptance of a run to its commit report, decision present and writer free
  localparam int unsigned REC_LATENCY = 8;

  task automatic wait_commit(time since);
    int guard = 0;
    forever begin
      @(posedge clk);
      if (done_valid && done.commit) break;
      guard++;
      if (guard > WATCHDOG) $fatal(1, "commit report timed out");
    end
    if (($time - since) / 2 != REC_LATENCY) begin
      $error("commit report %0d cycles after its run, expected %0d", ($time - since) / 2,
             REC_LATENCY);
      errors++;
    end
    latency_checked++;
    @(negedge clk);
  endtask

  task automatic wait_reports(int count);
    int seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (done_valid && done.commit) seen++;
    end
    @(negedge clk);
  endtask

  // Blocks arrive at most one every eight cycles and Intra 16x16 macroblocks follow each other
  // as in the loop, so an Intra 16x16 macroblock leaves four blocks of words queued. Every Intra
  // 8x8 block must report its commit exactly REC_LATENCY cycles after its last run, and the
  // output stage must never wait.
  task automatic paced_phase();
    paced = 1'b1;
    for (int index = 0; index < 104; index++) begin
      mb_t mb;
      time last_run;
      mb = mbs[index];
      expect_mb(mb);
      last_run = 0;
      for (int op = 0; op < mb.ops.size(); op++) begin
        send(mb, mb.ops[op]);
        if (mb.i16) begin
          // the next macroblock starts once quadrant 3 is reported, after four cycles of setup
          if (op == mb.ops.size() - 1) begin
            wait_reports(2);
            repeat (4) @(negedge clk);
          end
          continue;
        end
        if (!mb.ops[op].commit_op) last_run = accepted_at;
        if (mb.ops[op].final_run) begin
          wait_commit(accepted_at);
          repeat (7) @(negedge clk);
        end else if (mb.ops[op].commit_op) begin
          wait_commit(last_run);
          repeat (7) @(negedge clk);
        end
      end
    end
    wait_drained();
    paced = 1'b0;
  endtask

  function automatic int held_results();
    return $countones(dut.ent_valid_r & ~dut.ent_queued_r);
  endfunction

  // A later run of a block arrives while the result of an earlier one waits for its decision.
  // A flush during the restart must leave the unit idle with nothing to write, and the same
  // restart run to the end must commit only the winner.
  task automatic restart_phase();
    int index;
    index = 0;
    while (mbs[index].i16 || mbs[index].addr % 2 == 0 || mbs[index].ops.size() < 3
           || mbs[index].ops[1].blk != 0 || mbs[index].ops[0].final_run) begin
      index++;
    end
    for (int abort = 1; abort >= 0; abort--) begin
      mb_t mb;
      mb = mbs[index];
      if (!abort) expect_mb(mb);
      for (int op = 0; op < mb.ops.size(); op++) begin
        if (op == 1 && held_results() != 1) begin
          $error("the first run is not held for its decision before the restart");
          errors++;
        end
        send(mb, mb.ops[op]);
        if (op == 0) repeat (REC_LATENCY + 2) @(negedge clk);
        if (op == 1) begin
          // the superseded result leaves in the cycle after the later run is accepted
          @(negedge clk);
          if (held_results() != 0) begin
            $error("a superseded result is still held after the restart");
            errors++;
          end
        end
        if (abort && op == 1) begin
          repeat (2) @(negedge clk);
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
          if (!idle) begin
            $error("unit not idle after a flush during a restart");
            errors++;
          end
          clear_expectations();
          break;
        end
      end
      repeat (REC_LATENCY + 20) @(negedge clk);
    end
    wait_drained();
    $display("restart of macroblock %0d flushed, then run to its commit", index);
  endtask

  initial begin
    int  seed;
    int  abort_at[2];
    mb_t mb;
    seed            = $urandom(7);
    cycle           = 0;
    busy_cycles     = 0;
    last_progress   = 0;
    errors          = 0;
    commits_seen    = 0;
    runs_checked    = 0;
    words_seen      = 0;
    rows_seen       = 0;
    stall_cycles    = 0;
    paced           = 1'b0;
    paced_waits     = 0;
    latency_checked = 0;
    rst_n           = 1'b0;
    flush           = 1'b0;
    drive_idle();
    load_vectors();
    clear_expectations();
    abort_at = '{150, 300};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // back-to-back first, then with gaps
    for (int index = 0; index < mbs.size(); index++) begin
      int cut;
      mb  = mbs[index];
      // an abort comes before any block of the macroblock can commit
      cut = (index == abort_at[0] || index == abort_at[1]) ? 1 : mb.ops.size();
      if (cut == mb.ops.size()) expect_mb(mb);
      for (int op = 0; op < cut; op++) begin
        send(mb, mb.ops[op]);
        if (index >= 60 && cut == mb.ops.size()) gap(3);
      end
      if (index == abort_at[0]) begin
        repeat ($urandom_range(3, 0)) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        clear_expectations();
        $display("flush after %0d of %0d operations of macroblock %0d", cut, mb.ops.size(), index);
      end else if (index == abort_at[1]) begin
        repeat ($urandom_range(3, 0)) @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        clear_expectations();
        $display("reset after %0d of %0d operations of macroblock %0d", cut, mb.ops.size(), index);
      end
    end
    wait_drained();
    repeat (4) @(negedge clk);

    paced_phase();
    restart_phase();

    if (expect_commit.size() != 0 || expect_written.size() != 0) begin
      $error("%0d commits and %0d written reports missing", expect_commit.size(),
             expect_written.size());
      errors++;
    end
    $display("macroblocks %0d, runs checked %0d, commits %0d, words %0d, reconstruction rows %0d",
             mbs.size(), runs_checked, commits_seen, words_seen, rows_seen);
    $display("cycles %0d, enabled %0d, input stalled %0d", cycle, busy_cycles, stall_cycles);
    $display("latency %0d checked on %0d blocks, output waits at loop pace %0d", REC_LATENCY,
             latency_checked, paced_waits);
    if (paced_waits != 0) begin
      $error("the output stage waited at loop pace");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
