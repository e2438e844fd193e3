module tb_cd;

  import alr_pkg::*;

  localparam int MAX_CASES = 32;
  localparam int FIELDS = 72;
  localparam int SLOTS_MAX = 8;
  localparam int LATENCY_MAX = 8;
  localparam int WATCHDOG = 20000;
  localparam int BUDGET = 40;

  // expected field positions in the vector file
  localparam int F_ADDR = 0;
  localparam int F_X = 1;
  localparam int F_Y = 2;
  localparam int F_AVAIL = 3;
  localparam int F_FIRST = 7;
  localparam int F_LAST = 8;
  localparam int F_I16 = 9;
  localparam int F_I16_MODE = 10;
  localparam int F_COUNT = 11;
  localparam int F_MODE = 15;
  localparam int F_ACTIVITY = 31;
  localparam int F_SAD16 = 32;
  localparam int F_SAD8 = 36;

  // run settings of each pass: stall, lag, latencies, row slots, throughput check, aborts
  localparam int PASSES = 4;
  localparam int PASS_STALL[PASSES] = '{25, 0, 60, 15};
  localparam int PASS_LAG[PASSES] = '{40, 4, 150, 20};
  localparam int PASS_RB_LATENCY[PASSES] = '{2, 4, 1, 3};
  localparam int PASS_NBR_LATENCY[PASSES] = '{1, 2, 4, 3};
  localparam int PASS_SLOTS[PASSES] = '{3, 4, 2, 3};
  localparam int PASS_PERF[PASSES] = '{0, 1, 0, 0};
  localparam int PASS_DISTURB[PASSES] = '{0, 0, 0, 1};

  int                           stall;
  int                           lag;
  int                           rb_latency;
  int                           nbr_latency;
  int                           slots;
  int                           perf;
  int                           disturb;
  int unsigned                  seed;

  // cases
  int                           cases;
  string                        case_name        [  MAX_CASES];
  int                           case_wm          [  MAX_CASES];
  int                           case_hm          [  MAX_CASES];
  int                           case_qp          [  MAX_CASES];
  int                           case_slice       [  MAX_CASES];
  int                           src_base         [  MAX_CASES];
  int                           top_base         [  MAX_CASES];
  int                           exp_base         [  MAX_CASES];
  logic         [   WORD_W-1:0] src_mem          [          $];
  logic         [   WORD_W-1:0] top_mem          [          $];
  int                           exp_mem          [          $];

  // dut
  logic                         clk;
  logic                         gated_clk;
  logic                         rst_n;
  logic                         flush;
  logic                         idle;
  logic                         busy;
  job_t         [JOB_SLOTS-1:0] jobs;
  logic                         row_valid;
  logic                         row_ready;
  row_token_t                   row_token;
  logic                         rb_valid;
  logic                         rb_ready;
  rowbuf_addr_t                 rb_addr;
  logic                         rb_data_valid;
  logic         [   WORD_W-1:0] rb_data;
  logic                         row_release;
  logic                         nbr_valid;
  logic                         nbr_ready;
  nbr_rd_req_t                  nbr_req;
  logic                         nbr_data_valid;
  logic         [   WORD_W-1:0] nbr_data;
  logic                         mb_valid;
  logic                         mb_ready;
  cd_mb_t                       mb;

  // the same unit on the free-running clock
  logic                         free_idle;
  logic                         free_busy;
  logic                         free_row_ready;
  logic                         free_rb_valid;
  rowbuf_addr_t                 free_rb_addr;
  logic                         free_row_release;
  logic                         free_nbr_valid;
  nbr_rd_req_t                  free_nbr_req;
  logic                         free_mb_valid;
  cd_mb_t                       free_mb;

  // testbench state
  longint                       cycle;
  int                           restart_frame;
  int                           seq_next;
  int                           frame_seq_of     [  MAX_CASES];
  bit                           frame_started    [  MAX_CASES];
  bit                           frame_done       [  MAX_CASES];
  int                           offer_frame;
  int                           offer_row;
  int                           slot_next;
  bit                           slot_busy        [  SLOTS_MAX];
  int                           slot_frame       [  SLOTS_MAX];
  int                           slot_row         [  SLOTS_MAX];
  int                           slot_reads       [  SLOTS_MAX];
  int                           held             [          $];
  int                           slot_of_row      [int];
  bit                           agents_hold;
  bit                           offer_now;
  bit                           reset_seen;
  bit                           rb_pipe_valid    [LATENCY_MAX];
  logic         [   WORD_W-1:0] rb_pipe_data     [LATENCY_MAX];
  bit                           nbr_pipe_valid   [LATENCY_MAX];
  logic         [   WORD_W-1:0] nbr_pipe_data    [LATENCY_MAX];
  bit                           nbr_allow;
  int                           committed        [  MAX_CASES];
  int                           commit_frame     [          $];
  int                           commit_addr      [          $];
  longint                       commit_due       [          $];
  int                           out_frame;
  int                           out_addr;
  longint                       last_out;
  longint                       last_progress;
  int                           checked;
  int                           errors;
  longint                       perf_max;
  longint                       perf_sum;
  int                           perf_count;
  longint                       busy_cycles;
  int                           waited_reads;
  bit                           waiting;
  int                           seen_sad8        [          $];
  int                           seen_sad16       [          $];

  alr_clk_gate u_gate (
      .i_clk  (clk),
      .i_en   (busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (gated_clk)
  );

  alr_cd u_dut (
      .i_clk           (gated_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .o_idle          (idle),
      .o_busy          (busy),
      .i_jobs          (jobs),
      .i_row_valid     (row_valid),
      .o_row_ready     (row_ready),
      .i_row_token     (row_token),
      .o_rb_valid      (rb_valid),
      .i_rb_ready      (rb_ready),
      .o_rb_addr       (rb_addr),
      .i_rb_data_valid (rb_data_valid),
      .i_rb_data       (rb_data),
      .o_row_release   (row_release),
      .o_nbr_valid     (nbr_valid),
      .i_nbr_ready     (nbr_ready),
      .o_nbr_req       (nbr_req),
      .i_nbr_data_valid(nbr_data_valid),
      .i_nbr_data      (nbr_data),
      .o_mb_valid      (mb_valid),
      .i_mb_ready      (mb_ready),
      .o_mb            (mb)
  );

  alr_cd u_free (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .o_idle          (free_idle),
      .o_busy          (free_busy),
      .i_jobs          (jobs),
      .i_row_valid     (row_valid),
      .o_row_ready     (free_row_ready),
      .i_row_token     (row_token),
      .o_rb_valid      (free_rb_valid),
      .i_rb_ready      (rb_ready),
      .o_rb_addr       (free_rb_addr),
      .i_rb_data_valid (rb_data_valid),
      .i_rb_data       (rb_data),
      .o_row_release   (free_row_release),
      .o_nbr_valid     (free_nbr_valid),
      .i_nbr_ready     (nbr_ready),
      .o_nbr_req       (free_nbr_req),
      .i_nbr_data_valid(nbr_data_valid),
      .i_nbr_data      (nbr_data),
      .o_mb_valid      (free_mb_valid),
      .i_mb_ready      (mb_ready),
      .o_mb            (free_mb)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int expected(int frame, int addr, int field);
    return exp_mem[exp_base[frame]+addr*FIELDS+field];
  endfunction

  // frame of a sequence number among the frames that are started and not fully committed
  function automatic int frame_of_seq(int seq);
    for (int f = 0; f < cases; f++) begin
      if (frame_started[f] && frame_seq_of[f] == seq
          && committed[f] < case_wm[f] * case_hm[f]) begin
        return f;
      end
    end
    return -1;
  endfunction

  // vectors
  task automatic load_vectors();
    int                 fd;
    int                 code;
    string              tag;
    int                 width;
    int                 height;
    logic  [WORD_W-1:0] value;
    int                 number;
    fd = $fopen("cd_vectors.txt", "r");
    if (fd == 0) $fatal(1, "cd_vectors.txt missing, prepare did not run");
    code = $fscanf(fd, "%s %d", tag, cases);
    if (code != 2 || tag != "cases" || cases > MAX_CASES) $fatal(1, "bad vector header");
    for (int c = 0; c < cases; c++) begin
      code = $fscanf(
          fd,
          "%s %s %d %d %d %d %d %d",
          tag,
          case_name[c],
          width,
          height,
          case_wm[c],
          case_hm[c],
          case_qp[c],
          case_slice[c]
      );
      if (code != 8 || tag != "case") $fatal(1, "bad case header %0d", c);
      src_base[c] = src_mem.size();
      for (int i = 0; i < 16 * case_wm[c] * case_hm[c]; i++) begin
        code = $fscanf(fd, "%h", value);
        src_mem.push_back(value);
      end
      top_base[c] = top_mem.size();
      for (int i = 0; i < case_wm[c] * case_hm[c]; i++) begin
        code = $fscanf(fd, "%h", value);
        top_mem.push_back(value);
      end
      exp_base[c] = exp_mem.size();
      for (int i = 0; i < FIELDS * case_wm[c] * case_hm[c]; i++) begin
        code = $fscanf(fd, "%d", number);
        if (code != 1) $fatal(1, "short expectation in case %0d", c);
        exp_mem.push_back(number);
      end
    end
    $fclose(fd);
  endtask

  // every agent returns to the restart frame on an abort
  function automatic void restart_state();
    offer_now   = 1'b1;
    offer_frame = restart_frame;
    offer_row   = 0;
    slot_next   = 0;
    seq_next    = 0;
    held.delete();
    for (int s = 0; s < SLOTS_MAX; s++) begin
      slot_busy[s] = 1'b0;
    end
    for (int f = 0; f < restart_frame; f++) begin
      committed[f] = case_wm[f] * case_hm[f];
    end
    for (int f = restart_frame; f < cases; f++) begin
      frame_started[f] = 1'b0;
      frame_done[f]    = 1'b0;
      committed[f]     = 0;
    end
    commit_frame.delete();
    commit_addr.delete();
    commit_due.delete();
    seen_sad8.delete();
    seen_sad16.delete();
    out_frame = restart_frame;
    out_addr  = 0;
    last_out  = -1;
  endfunction

  // a slot is free, the job slot is no longer used by an older frame, and no random stall
  function automatic bit may_offer();
    if (offer_frame >= cases || slot_busy[slot_next]) return 1'b0;
    if (offer_row == 0 && offer_frame >= JOB_SLOTS && !frame_done[offer_frame-JOB_SLOTS]) begin
      return 1'b0;
    end
    return offer_now || !chance(stall);
  endfunction

  // row tokens, as fetch offers them, the first one in the cycle in which reset ends
  always @(posedge clk) begin
    if (agents_hold || flush) begin
      row_valid <= 1'b0;
    end else begin
      if (row_valid && row_ready) begin
        slot_busy[row_token.row_slot]           = 1'b1;
        slot_frame[row_token.row_slot]          = offer_frame;
        slot_row[row_token.row_slot]            = offer_row;
        slot_reads[row_token.row_slot]          = 0;
        slot_of_row[offer_frame*1024+offer_row] = int'(row_token.row_slot);
        held.push_back(row_token.row_slot);
        slot_next = (slot_next + 1) % slots;
        if (row_token.last_row) begin
          offer_frame++;
          offer_row = 0;
        end else begin
          offer_row++;
        end
      end
      if ((!row_valid || row_ready) && may_offer()) begin
        if (offer_row == 0) begin
          frame_started[offer_frame] = 1'b1;
          frame_seq_of[offer_frame]  = seq_next;
          seq_next                   = (seq_next + 1) % 4;
          jobs[offer_frame%JOB_SLOTS] <= job_of(offer_frame);
        end
        offer_now = 1'b0;
        row_valid           <= 1'b1;
        row_token.job       <= JOB_W'(offer_frame % JOB_SLOTS);
        row_token.frame_seq <= FRAME_SEQ_W'(frame_seq_of[offer_frame]);
        row_token.mb_y      <= MB_Y_W'(offer_row);
        row_token.row_slot  <= ROW_SLOT_W'(slot_next);
        row_token.last_row  <= (offer_row == case_hm[offer_frame] - 1);
      end else if (row_valid && row_ready) begin
        row_valid <= 1'b0;
      end
    end
  end

  function automatic job_t job_of(int f);
    job_t job;
    job            = '0;
    job.width_mbs  = MB_X_W'(case_wm[f]);
    job.height_mbs = MB_Y_W'(case_hm[f]);
    job.frame_mbs  = MB_ADDR_W'(case_wm[f] * case_hm[f]);
    job.width      = DIM_W'(16 * case_wm[f]);
    job.height     = DIM_W'(16 * case_hm[f]);
    job.slice_mbs  = MB_ADDR_W'(case_slice[f]);
    job.qp         = QP_W'(case_qp[f]);
    return job;
  endfunction

  // the first cycle after reset carries a token, and the unit takes it
  always @(posedge clk) begin
    reset_seen <= rst_n;
    if (rst_n && !reset_seen && !(row_valid && row_ready)) begin
      fail("no row token taken in the first cycle after reset");
    end
  end

  // row releases come in order, after every word of the row was read
  always @(posedge clk) begin
    if (rst_n && !flush && row_release) begin
      int s;
      if (held.size() == 0) begin
        fail("release with no row held");
      end else begin
        s = held.pop_front();
        if (slot_reads[s] != 16 * case_wm[slot_frame[s]]) begin
          fail($sformatf(
               "row %0d of frame %0d released after %0d of %0d reads",
               slot_row[s],
               slot_frame[s],
               slot_reads[s],
               16 * case_wm[slot_frame[s]]
               ));
        end
        slot_busy[s] = 1'b0;
      end
    end
  end

  // row buffer reads, fixed latency
  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ready <= 1'b0;
      for (int i = 0; i < LATENCY_MAX; i++) rb_pipe_valid[i] <= 1'b0;
    end else begin
      bit                take;
      logic [WORD_W-1:0] value;
      take  = rb_valid && rb_ready;
      value = '0;
      if (take) begin
        int s;
        int f;
        int index;
        s = rb_addr.row_slot;
        f = slot_frame[s];
        if (!slot_busy[s]) begin
          fail($sformatf("read of row slot %0d that is not held", s));
        end else if (rb_addr.mb_x >= case_wm[f]) begin
          fail($sformatf("read beyond the row, column %0d", rb_addr.mb_x));
        end else begin
          index = src_base[f] + (slot_row[s] * 16 + int'(rb_addr.line)) * case_wm[f]
              + int'(rb_addr.mb_x);
          value = src_mem[index];
          slot_reads[s]++;
        end
      end
      rb_pipe_valid[0] <= take && !flush;
      rb_pipe_data[0]  <= value;
      for (int i = 1; i < LATENCY_MAX; i++) begin
        rb_pipe_valid[i] <= rb_pipe_valid[i-1];
        rb_pipe_data[i]  <= rb_pipe_data[i-1];
      end
      rb_ready <= !flush && !chance(stall);
    end
  end

  assign rb_data_valid = rb_pipe_valid[rb_latency-1];
  assign rb_data       = rb_pipe_data[rb_latency-1];

  // top line reads wait for the commit of the macroblock above
  function automatic bit top_committed(nbr_rd_req_t req);
    int f;
    f = frame_of_seq(int'(req.need_seq));
    return (f >= 0) && (committed[f] > int'(req.need_addr));
  endfunction

  assign nbr_ready = rst_n && nbr_allow && nbr_valid && top_committed(nbr_req);

  // reads that found their macroblock not yet committed
  always @(posedge clk) begin
    if (rst_n && !flush && nbr_valid) begin
      if (!top_committed(nbr_req)) waiting = 1'b1;
      if (nbr_ready) begin
        if (waiting) waited_reads++;
        waiting = 1'b0;
      end
    end else begin
      waiting = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nbr_allow <= 1'b0;
      for (int i = 0; i < LATENCY_MAX; i++) nbr_pipe_valid[i] <= 1'b0;
    end else begin
      bit                take;
      logic [WORD_W-1:0] value;
      take  = nbr_valid && nbr_ready;
      value = '0;
      if (take) begin
        int f;
        int addr;
        f    = frame_of_seq(int'(nbr_req.need_seq));
        addr = int'(nbr_req.need_addr);
        if (addr % case_wm[f] != int'(nbr_req.col)) begin
          fail($sformatf("top line read of column %0d for macroblock %0d", nbr_req.col, addr));
        end
        if (committed[f] > addr + case_wm[f]) begin
          fail($sformatf(
               "top line column %0d read after macroblock %0d committed",
               nbr_req.col,
               addr + case_wm[f]
               ));
        end
        value = top_mem[top_base[f]+addr];
      end
      nbr_pipe_valid[0] <= take && !flush;
      nbr_pipe_data[0]  <= value;
      for (int i = 1; i < LATENCY_MAX; i++) begin
        nbr_pipe_valid[i] <= nbr_pipe_valid[i-1];
        nbr_pipe_data[i]  <= nbr_pipe_data[i-1];
      end
      nbr_allow <= !flush && !chance(stall);
    end
  end

  assign nbr_data_valid = nbr_pipe_valid[nbr_latency-1];
  assign nbr_data       = nbr_pipe_data[nbr_latency-1];

  // commits of the loop, in raster order with a lag. they land on the falling edge because the
  // top-line ready is a function of them, and the unit and the read agent must see one value.
  always @(negedge clk) begin
    if (rst_n && !flush && commit_due.size() != 0 && commit_due[0] <= cycle) begin
      int f;
      f = commit_frame.pop_front();
      if (commit_addr.pop_front() != committed[f]) fail("commit out of order");
      void'(commit_due.pop_front());
      committed[f]++;
    end
  end

  // output check
  always @(posedge clk) begin
    if (!rst_n) begin
      mb_ready <= 1'b0;
    end else begin
      if (mb_valid && mb_ready && !flush) begin
        check_mb();
      end
      mb_ready <= !chance(stall);
    end
  end

  task automatic check_mb();
    int    f;
    int    a;
    int    wm;
    string why;
    f   = out_frame;
    a   = out_addr;
    why = "";
    if (f >= cases) begin
      fail("macroblock after the last frame");
      return;
    end
    wm = case_wm[f];
    if (int'(mb.pos.mb_addr) != expected(f, a, F_ADDR)) why = {why, " addr"};
    if (int'(mb.pos.job) != f % JOB_SLOTS) why = {why, " job"};
    if (int'(mb.pos.frame_seq) != frame_seq_of[f]) why = {why, " frame_seq"};
    if (int'(mb.pos.mb_x) != expected(f, a, F_X)) why = {why, " mb_x"};
    if (int'(mb.pos.mb_y) != expected(f, a, F_Y)) why = {why, " mb_y"};
    if (int'(mb.pos.avail_a) != expected(f, a, F_AVAIL)) why = {why, " avail_a"};
    if (int'(mb.pos.avail_b) != expected(f, a, F_AVAIL + 1)) why = {why, " avail_b"};
    if (int'(mb.pos.avail_c) != expected(f, a, F_AVAIL + 2)) why = {why, " avail_c"};
    if (int'(mb.pos.avail_d) != expected(f, a, F_AVAIL + 3)) why = {why, " avail_d"};
    if (int'(mb.pos.first_in_slice) != expected(f, a, F_FIRST)) why = {why, " first_in_slice"};
    if (int'(mb.pos.last_in_slice) != expected(f, a, F_LAST)) why = {why, " last_in_slice"};
    if (mb.pos.last_in_row != (a % wm == wm - 1)) why = {why, " last_in_row"};
    if (mb.pos.last_in_frame != (a == wm * case_hm[f] - 1)) why = {why, " last_in_frame"};
    if (int'(mb.pos.row_slot) != slot_of_row[f*1024+a/wm]) begin
      why = {why, " row_slot"};
    end
    if (int'(mb.i16) != expected(f, a, F_I16)) why = {why, " i16"};
    if (int'(mb.i16_mode) != expected(f, a, F_I16_MODE)) why = {why, " i16_mode"};
    for (int b = 0; b < 4; b++) begin
      if (int'(mb.cand_count[b]) != expected(f, a, F_COUNT + b)) begin
        why = {why, $sformatf(" cand_count[%0d]", b)};
      end
      for (int r = 0; r < 4; r++) begin
        if (int'(mb.cand_mode[b][r]) != expected(f, a, F_MODE + 4 * b + r)) begin
          why = {why, $sformatf(" cand_mode[%0d][%0d]", b, r)};
        end
      end
    end
    if (int'(mb.activity) != expected(f, a, F_ACTIVITY)) why = {why, " activity"};
    if (why != "") begin
      $display("  expected i16 %0d mode %0d counts %0d %0d %0d %0d activity %0d", expected(
               f, a, F_I16), expected(f, a, F_I16_MODE), expected(f, a, F_COUNT), expected(
               f, a, F_COUNT + 1), expected(f, a, F_COUNT + 2), expected(f, a, F_COUNT + 3),
               expected(f, a, F_ACTIVITY));
      $display("  observed i16 %0d mode %0d counts %0d %0d %0d %0d activity %0d", mb.i16,
               mb.i16_mode, mb.cand_count[0], mb.cand_count[1], mb.cand_count[2], mb.cand_count[3],
               mb.activity);
      for (int b = 0; b < 4; b++) begin
        $display("  block %0d expected %0d %0d %0d %0d observed %0d %0d %0d %0d", b, expected(
                 f, a, F_MODE + 4 * b), expected(f, a, F_MODE + 4 * b + 1), expected(
                 f, a, F_MODE + 4 * b + 2), expected(f, a, F_MODE + 4 * b + 3), mb.cand_mode[b][0],
                 mb.cand_mode[b][1], mb.cand_mode[b][2], mb.cand_mode[b][3]);
      end
      show_sads(f, a);
      fail($sformatf("case %0d (%s) macroblock %0d:%s", f, case_name[f], a, why));
    end
    for (int i = 0; i < 36 && seen_sad8.size() != 0; i++) void'(seen_sad8.pop_front());
    for (int i = 0; i < 4 && seen_sad16.size() != 0; i++) void'(seen_sad16.pop_front());
    checked++;

    // throughput between neighbours in frames wide enough that the top line never waits
    if (perf != 0 && a != 0 && wm >= 4 && last_out >= 0) begin
      longint gap;
      gap = cycle - last_out;
      perf_sum += gap;
      perf_count++;
      if (gap > perf_max) perf_max = gap;
      if (gap > BUDGET) begin
        fail($sformatf("case %0d macroblock %0d took %0d cycles", f, a, gap));
      end
    end
    last_out      = cycle;
    last_progress = cycle;

    commit_frame.push_back(f);
    commit_addr.push_back(a);
    commit_due.push_back(cycle + 1 + longint'($urandom % (lag + 1)));
    out_addr++;
    if (out_addr == wm * case_hm[f]) begin
      frame_done[f] = 1'b1;
      out_frame++;
      out_addr = 0;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (busy) busy_cycles <= busy_cycles + 1;
    if (rst_n && cycle - last_progress > WATCHDOG) begin
      $fatal(1, "watchdog: no macroblock for %0d cycles (frame %0d, macroblock %0d)", WATCHDOG,
             out_frame, out_addr);
    end
  end

  // a gated clock must never change what the unit does
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (free_idle != idle || free_busy != busy || free_row_ready != row_ready
          || free_rb_valid != rb_valid || free_row_release != row_release
          || free_nbr_valid != nbr_valid || free_mb_valid != mb_valid
          || (rb_valid && free_rb_addr != rb_addr) || (nbr_valid && free_nbr_req != nbr_req)
          || (mb_valid && free_mb != mb)) begin
        fail($sformatf("cycle %0d: gated unit differs from the unit on the free clock", cycle));
      end
    end
  end

  function automatic bit pipes_empty();
    for (int i = 0; i < LATENCY_MAX; i++) begin
      if (rb_pipe_valid[i] || nbr_pipe_valid[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // engine sums, kept for the report of a mismatch only
  always @(posedge gated_clk) begin
    if (rst_n && !flush && u_dut.u_engine.o_blk_valid) begin
      for (int m = 0; m < 9; m++) seen_sad8.push_back(int'(u_dut.u_engine.o_sad8[m]));
    end
    if (rst_n && !flush && u_dut.u_engine.o_mb_valid) begin
      for (int m = 0; m < 4; m++) seen_sad16.push_back(int'(u_dut.u_engine.o_sad16[m]));
    end
  end

  function automatic void show_sads(int f, int a);
    string line;
    line = "  sad16 expected";
    for (int m = 0; m < 4; m++) line = {line, $sformatf(" %0d", expected(f, a, F_SAD16 + m))};
    line = {line, " observed"};
    for (int m = 0; m < 4 && m < seen_sad16.size(); m++) begin
      line = {line, $sformatf(" %0d", seen_sad16[m])};
    end
    $display("%s", line);
    for (int b = 0; b < 4; b++) begin
      line = $sformatf("  sad8[%0d] expected", b);
      for (int m = 0; m < 9; m++)
      line = {line, $sformatf(" %0d", expected(f, a, F_SAD8 + 9 * b + m))};
      line = {line, " observed"};
      for (int m = 0; m < 9 && 9 * b + m < seen_sad8.size(); m++) begin
        line = {line, $sformatf(" %0d", seen_sad8[9*b+m])};
      end
      $display("%s", line);
    end
  endfunction

  // abort and reset in the middle of a frame
  task automatic disturb_at(int frame, int count, bit use_reset, int length);
    wait (out_frame > frame || (out_frame == frame && out_addr >= count));
    @(posedge clk);
    restart_frame = (out_frame > frame) ? out_frame : frame;
    if (restart_frame >= cases) return;
    $display("%0t: %s at frame %0d macroblock %0d, restart at frame %0d", $time,
             use_reset ? "reset" : "flush", out_frame, out_addr, restart_frame);
    if (use_reset) begin
      rst_n       <= 1'b0;
      agents_hold <= 1'b1;
      @(posedge clk);
      restart_state();
      repeat (length) @(posedge clk);
      agents_hold <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      flush <= 1'b1;
      repeat (length) @(posedge clk);
      while (!idle || !pipes_empty()) @(posedge clk);
      restart_state();
      flush <= 1'b0;
    end
    last_progress = cycle;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors();

    flush         = 1'b0;
    rst_n         = 1'b0;
    cycle         = 0;
    jobs          = '0;
    restart_frame = 0;
    checked       = 0;
    errors        = 0;
    perf_max      = 0;
    perf_sum      = 0;
    perf_count    = 0;
    busy_cycles   = 0;
    last_progress = 0;
    agents_hold   = 1'b1;

    for (int pass = 0; pass < PASSES; pass++) begin
      stall      = PASS_STALL[pass];
      lag        = PASS_LAG[pass];
      rb_latency = PASS_RB_LATENCY[pass];
      if ($value$plusargs("rb_latency=%d", rb_latency)) begin
        if (rb_latency < 1 || rb_latency > LATENCY_MAX) $fatal(1, "bad row buffer latency");
      end
      nbr_latency   = PASS_NBR_LATENCY[pass];
      slots         = PASS_SLOTS[pass];
      perf          = PASS_PERF[pass];
      disturb       = PASS_DISTURB[pass];
      restart_frame = 0;
      restart_state();
      checked      = 0;
      busy_cycles  = 0;
      waited_reads = 0;
      $display("pass %0d: %0d cases, stall %0d%%, lag %0d, latencies %0d and %0d, %0d row slots",
               pass, cases, stall, lag, rb_latency, nbr_latency, slots);
      if (pass == 0) begin
        repeat (3) @(posedge clk);
        agents_hold <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        agents_hold <= 1'b0;
      end

      if (disturb != 0) begin
        disturb_at(1, 3, 1'b0, 2);
        disturb_at(3, 5, 1'b1, 3);
        disturb_at(6, 1, 1'b0, 1);
        disturb_at(9, 11, 1'b1, 1);
        disturb_at(12, 2, 1'b0, 4);
      end

      wait (out_frame == cases);
      repeat (200) @(posedge clk);
      if (!idle || busy) fail("not idle at the end of the pass");
      if (held.size() != 0) fail($sformatf("%0d rows never released", held.size()));
      $display("%0d macroblocks checked, %0d busy cycles, %0d top-line reads waited for a commit",
               checked, busy_cycles, waited_reads);
      if (perf != 0) begin
        if (perf_count == 0) fail("no throughput sample");
        else
          $display(
              "cycles per macroblock: average %0.2f, maximum %0d over %0d macroblocks",
              real'(perf_sum) / real'(perf_count),
              perf_max,
              perf_count
          );
      end
      agents_hold <= 1'b1;
      @(posedge clk);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
