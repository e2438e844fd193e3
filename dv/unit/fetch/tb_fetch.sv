module tb_fetch;
  import alr_pkg::*;

  parameter int unsigned MAX_WIDTH = 7680;
  parameter int unsigned READ_OUTSTANDING = 8;

  localparam int unsigned CLIENTS = 3;
  localparam int unsigned CD = 0;
  localparam int unsigned FD = 1;
  localparam int unsigned CHROMA = 2;
  localparam int unsigned READ_LATENCY = 4;
  localparam longint unsigned CYCLE_LIMIT = 6_000_000;
  localparam int unsigned STALL_LIMIT = 40_000;
  localparam int unsigned PLANE_LUMA = 0;
  localparam int unsigned PLANE_CHROMA = 1;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct {
    int unsigned width;
    int unsigned height;
    int unsigned luma_stride;
    int unsigned chroma_stride;
    addr_t       luma_addr;
    addr_t       chroma_addr;
    int unsigned seed;
    bit          slow_last;
  } frame_t;

  typedef struct {
    frame_t                 frame;
    logic [JOB_W-1:0]       job;
    logic [FRAME_SEQ_W-1:0] seq;
    int unsigned            next_mb_y;
  } started_t;

  typedef struct {
    logic [WORD_W-1:0] word;
    longint unsigned   cycle;
  } pending_t;

  typedef enum int {
    READER_IDLE,
    READER_REQUEST,
    READER_DRAIN,
    READER_HOLD
  } reader_state_e;

  // clock, reset and abort
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic gated_clk;
  always #1 clk = ~clk;

  // fetch ports
  logic                                     idle;
  logic                                     busy;
  job_t         [JOB_SLOTS-1:0]             jobs;
  logic                                     start_valid;
  logic                                     start_ready;
  frame_tag_t                               start_frame;
  logic                                     read_error;
  logic                                     arvalid;
  logic                                     arready;
  logic         [ AXI_ID_W-1:0]             arid;
  addr_t                                    araddr;
  logic         [AXI_LEN_W-1:0]             arlen;
  logic         [          2:0]             arsize;
  logic         [          1:0]             arburst;
  logic         [          3:0]             arcache;
  logic         [          2:0]             arprot;
  logic                                     rvalid;
  logic                                     rready;
  logic         [ AXI_ID_W-1:0]             rid;
  logic         [RD_DATA_W-1:0]             rdata;
  logic         [          1:0]             rresp;
  logic                                     rlast;
  logic                                     row_valid;
  logic                                     row_ready;
  row_token_t                               row_token;
  logic         [  CLIENTS-1:0]             rb_valid;
  logic         [  CLIENTS-1:0]             rb_ready;
  rowbuf_addr_t [  CLIENTS-1:0]             rb_addr;
  logic         [  CLIENTS-1:0]             rb_data_valid;
  logic         [  CLIENTS-1:0][WORD_W-1:0] rb_data;
  logic         [  CLIENTS-1:0]             row_release;

  // the same unit on the free-running clock
  logic                                     free_idle;
  logic                                     free_busy;
  logic                                     free_start_ready;
  logic                                     free_read_error;
  logic                                     free_arvalid;
  addr_t                                    free_araddr;
  logic         [AXI_LEN_W-1:0]             free_arlen;
  logic                                     free_rready;
  logic                                     free_row_valid;
  row_token_t                               free_row_token;
  logic         [  CLIENTS-1:0]             free_rb_ready;
  logic         [  CLIENTS-1:0]             free_rb_data_valid;
  logic         [  CLIENTS-1:0][WORD_W-1:0] free_rb_data;

  // the unit runs on its own gated clock, as in the top level
  alr_clk_gate u_gate (
      .i_clk  (clk),
      .i_en   (busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (gated_clk)
  );

  alr_fetch #(
      .MAX_WIDTH       (MAX_WIDTH),
      .READ_OUTSTANDING(READ_OUTSTANDING)
  ) u_dut (
      .i_clk                 (gated_clk),
      .i_rst_n               (rst_n),
      .i_flush               (flush),
      .o_idle                (idle),
      .o_busy                (busy),
      .i_jobs                (jobs),
      .i_start_valid         (start_valid),
      .o_start_ready         (start_ready),
      .i_start_frame         (start_frame),
      .o_read_error          (read_error),
      .o_arvalid             (arvalid),
      .i_arready             (arready),
      .o_arid                (arid),
      .o_araddr              (araddr),
      .o_arlen               (arlen),
      .o_arsize              (arsize),
      .o_arburst             (arburst),
      .o_arcache             (arcache),
      .o_arprot              (arprot),
      .i_rvalid              (rvalid),
      .o_rready              (rready),
      .i_rid                 (rid),
      .i_rdata               (rdata),
      .i_rresp               (rresp),
      .i_rlast               (rlast),
      .o_row_valid           (row_valid),
      .i_row_ready           (row_ready),
      .o_row_token           (row_token),
      .i_cd_rb_valid         (rb_valid[CD]),
      .o_cd_rb_ready         (rb_ready[CD]),
      .i_cd_rb_addr          (rb_addr[CD]),
      .o_cd_rb_data_valid    (rb_data_valid[CD]),
      .o_cd_rb_data          (rb_data[CD]),
      .i_fd_rb_valid         (rb_valid[FD]),
      .o_fd_rb_ready         (rb_ready[FD]),
      .i_fd_rb_addr          (rb_addr[FD]),
      .o_fd_rb_data_valid    (rb_data_valid[FD]),
      .o_fd_rb_data          (rb_data[FD]),
      .i_chroma_rb_valid     (rb_valid[CHROMA]),
      .o_chroma_rb_ready     (rb_ready[CHROMA]),
      .i_chroma_rb_addr      (rb_addr[CHROMA]),
      .o_chroma_rb_data_valid(rb_data_valid[CHROMA]),
      .o_chroma_rb_data      (rb_data[CHROMA]),
      .i_cd_row_release      (row_release[CD]),
      .i_fd_row_release      (row_release[FD]),
      .i_chroma_row_release  (row_release[CHROMA])
  );

  alr_fetch #(
      .MAX_WIDTH       (MAX_WIDTH),
      .READ_OUTSTANDING(READ_OUTSTANDING)
  ) u_free (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_flush               (flush),
      .o_idle                (free_idle),
      .o_busy                (free_busy),
      .i_jobs                (jobs),
      .i_start_valid         (start_valid),
      .o_start_ready         (free_start_ready),
      .i_start_frame         (start_frame),
      .o_read_error          (free_read_error),
      .o_arvalid             (free_arvalid),
      .i_arready             (arready),
      .o_arid                (),
      .o_araddr              (free_araddr),
      .o_arlen               (free_arlen),
      .o_arsize              (),
      .o_arburst             (),
      .o_arcache             (),
      .o_arprot              (),
      .i_rvalid              (rvalid),
      .o_rready              (free_rready),
      .i_rid                 (rid),
      .i_rdata               (rdata),
      .i_rresp               (rresp),
      .i_rlast               (rlast),
      .o_row_valid           (free_row_valid),
      .i_row_ready           (row_ready),
      .o_row_token           (free_row_token),
      .i_cd_rb_valid         (rb_valid[CD]),
      .o_cd_rb_ready         (free_rb_ready[CD]),
      .i_cd_rb_addr          (rb_addr[CD]),
      .o_cd_rb_data_valid    (free_rb_data_valid[CD]),
      .o_cd_rb_data          (free_rb_data[CD]),
      .i_fd_rb_valid         (rb_valid[FD]),
      .o_fd_rb_ready         (free_rb_ready[FD]),
      .i_fd_rb_addr          (rb_addr[FD]),
      .o_fd_rb_data_valid    (free_rb_data_valid[FD]),
      .o_fd_rb_data          (free_rb_data[FD]),
      .i_chroma_rb_valid     (rb_valid[CHROMA]),
      .o_chroma_rb_ready     (free_rb_ready[CHROMA]),
      .i_chroma_rb_addr      (rb_addr[CHROMA]),
      .o_chroma_rb_data_valid(free_rb_data_valid[CHROMA]),
      .o_chroma_rb_data      (free_rb_data[CHROMA]),
      .i_cd_row_release      (row_release[CD]),
      .i_fd_row_release      (row_release[FD]),
      .i_chroma_row_release  (row_release[CHROMA])
  );

  // a gated clock must never change what the unit does
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      bit same;
      same = (free_idle == idle) && (free_busy == busy) && (free_start_ready == start_ready)
          && (free_read_error == read_error) && (free_arvalid == arvalid)
          && (free_rready == rready) && (free_row_valid == row_valid)
          && (free_rb_ready == rb_ready) && (free_rb_data_valid == rb_data_valid)
          && (!arvalid || (free_araddr == araddr && free_arlen == arlen))
          && (!row_valid || free_row_token == row_token);
      for (int c = 0; c < CLIENTS; c++) begin
        if (rb_data_valid[c] && free_rb_data[c] != rb_data[c]) same = 1'b0;
      end
      if (!same) $error("cycle %0d: gated unit differs from the unit on the free clock", cycle);
    end
  end

  alr_axi_rd_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  // testbench knobs
  int unsigned     row_ready_pct = 70;
  int unsigned     request_pct = 70;
  int unsigned     release_delay_max = 40;
  int unsigned     slow_delay = 4000;
  int unsigned     early_release_pct = 30;
  int unsigned     lag_pct = 0;
  int unsigned     lag_max = 0;
  int              laggard = -1;
  int unsigned     laggard_delay = 4000;
  bit              start_in_reset = 1'b0;
  bit              error_armed = 1'b0;
  addr_t           error_frame_luma = '0;
  int unsigned     error_row = 0;

  // shared bookkeeping
  longint unsigned cycle = 0;
  longint unsigned last_activity = 0;
  frame_t          pending_q                 [            $];
  started_t        expect_q                  [            $];
  int unsigned     slot_starts               [    JOB_SLOTS];
  int unsigned     slot_ends                 [    JOB_SLOTS];
  int unsigned     last_releases             [    JOB_SLOTS];
  int unsigned     slot_holders              [ROW_SLOTS_MAX];
  row_token_t      client_rows               [      CLIENTS] [$];
  row_token_t      held_token                [      CLIENTS];
  row_token_t      release_token             [      CLIENTS];
  frame_t          job_frame                 [    JOB_SLOTS];
  bit              after_reset = 1'b0;
  pending_t        pending                   [      CLIENTS] [$];
  longint unsigned words_checked = 0;
  longint unsigned tokens_taken = 0;
  longint unsigned frames_done = 0;
  longint unsigned read_errors = 0;
  longint unsigned error_beats = 0;
  longint unsigned flush_error_beats = 0;
  longint unsigned beats_total = 0;
  longint unsigned last_beat_cycle = 0;
  longint unsigned gated_edges = 0;
  int unsigned     max_slot = 0;
  addr_t           next_free = 32'h0010_0000;
  int unsigned     frame_count = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  always @(posedge gated_clk) begin
    gated_edges <= gated_edges + 1;
  end

  // expected words, from the testbench copy of the frame
  function automatic logic [WORD_W-1:0] expected_word(frame_t frame, bit chroma, int unsigned mb_y,
                                                      int unsigned line, int unsigned mb_x);
    logic        [WORD_W-1:0] word;
    int unsigned              x;
    int unsigned              y;
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      if (!chroma) begin
        y = mb_y * 16 + line;
        x = mb_x * 16 + i;
        if (y > frame.height - 1) y = frame.height - 1;
        if (x > frame.width - 1) x = frame.width - 1;
        word[i*8+:8] = u_mem.pattern_byte(frame.seed, PLANE_LUMA, x, y);
      end else begin
        y = mb_y * 8 + line;
        x = mb_x * 8 + i / 2;
        if (y > frame.height / 2 - 1) y = frame.height / 2 - 1;
        if (x > frame.width / 2 - 1) x = frame.width / 2 - 1;
        word[i*8+:8] = u_mem.pattern_byte(frame.seed, PLANE_CHROMA, 2 * x + i % 2, y);
      end
    end
    return word;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int unsigned width_mbs(frame_t frame);
    return (frame.width + 15) / 16;
  endfunction

  function automatic int unsigned height_mbs(frame_t frame);
    return (frame.height + 15) / 16;
  endfunction

  function automatic job_t make_job(frame_t frame);
    job_t job;
    job               = '0;
    job.luma_addr     = frame.luma_addr;
    job.chroma_addr   = frame.chroma_addr;
    job.luma_stride   = STRIDE_W'(frame.luma_stride);
    job.chroma_stride = STRIDE_W'(frame.chroma_stride);
    job.width         = DIM_W'(frame.width);
    job.height        = DIM_W'(frame.height);
    job.width_mbs     = MB_X_W'(width_mbs(frame));
    job.height_mbs    = MB_Y_W'(height_mbs(frame));
    job.frame_mbs     = MB_ADDR_W'(width_mbs(frame) * height_mbs(frame));
    job.slice_mbs     = MB_ADDR_W'(width_mbs(frame));
    job.qp            = QP_W'(27);
    return job;
  endfunction

  // frame starts, as the job queue offers them
  always @(posedge clk) begin
    logic   [JOB_W-1:0] job;
    bit                 taken;
    frame_t             frame;
    if (!rst_n || flush) begin
      start_valid <= 1'b0;
      expect_q.delete();
      for (int s = 0; s < JOB_SLOTS; s++) begin
        slot_starts[s] = slot_ends[s];
      end
      start_frame <= '0;
      if (!rst_n && start_in_reset && (pending_q.size() != 0)) begin
        // offered while still in reset, so it is taken in the first cycle after reset
        frame = pending_q[0];
        jobs[0] <= make_job(frame);
        job_frame[0] = frame;
        start_frame <= '{job: '0, frame_seq: '0};
        start_valid <= 1'b1;
      end
      if (flush) begin
        pending_q.delete();
      end
      after_reset = !rst_n;
    end else begin
      taken = start_valid && start_ready;
      if (after_reset && start_valid && !start_ready) begin
        $error("start refused in the first cycle after reset");
      end
      after_reset = 1'b0;
      if (taken) begin
        job   = start_frame.job;
        frame = pending_q.pop_front();
        expect_q.push_back('{frame: frame, job: job, seq: start_frame.frame_seq, next_mb_y: 0});
        slot_starts[job]++;
        start_valid           <= 1'b0;
        start_frame.job       <= job + 1'b1;
        start_frame.frame_seq <= start_frame.frame_seq + 1'b1;
        job = job + 1'b1;
      end else begin
        job = start_frame.job;
      end
      if ((!start_valid || taken) && (pending_q.size() != 0)
          && (slot_starts[job] == slot_ends[job])) begin
        jobs[job] <= make_job(pending_q[0]);
        job_frame[job] = pending_q[0];
        start_valid <= 1'b1;
      end
    end
  end

  // tokens, releases and slot ownership
  always @(posedge clk) begin
    row_token_t token;
    if (!rst_n || flush) begin
      row_ready <= 1'b0;
      for (int s = 0; s < ROW_SLOTS_MAX; s++) begin
        slot_holders[s] = 0;
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        last_releases[s] = 0;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        client_rows[c].delete();
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (row_release[c]) begin
          token = release_token[c];
          if (slot_holders[token.row_slot] == 0) begin
            $error("slot %0d released more often than offered", token.row_slot);
          end else begin
            slot_holders[token.row_slot]--;
          end
          if (token.last_row) begin
            last_releases[token.job]++;
            if (last_releases[token.job] == CLIENTS) begin
              last_releases[token.job] = 0;
              slot_ends[token.job]++;
              frames_done++;
            end
          end
        end
      end

      if (row_valid && row_ready) begin
        token = row_token;
        tokens_taken++;
        last_activity = cycle;
        if (expect_q.size() == 0) begin
          $error("row token with no frame started");
        end else begin
          if ((token.job != expect_q[0].job) || (token.frame_seq != expect_q[0].seq)
              || (int'(token.mb_y) != expect_q[0].next_mb_y)) begin
            $error("token job %0d seq %0d row %0d, expected job %0d seq %0d row %0d", token.job,
                   token.frame_seq, token.mb_y, expect_q[0].job, expect_q[0].seq,
                   expect_q[0].next_mb_y);
          end
          if (token.last_row != (int'(token.mb_y) == height_mbs(expect_q[0].frame) - 1)) begin
            $error("last_row %0d on row %0d", token.last_row, token.mb_y);
          end
          if (error_armed && (expect_q[0].frame.luma_addr == error_frame_luma)
              && (int'(token.mb_y) >= error_row)) begin
            $error("row %0d offered after its read error", token.mb_y);
          end
          if (token.last_row) begin
            void'(expect_q.pop_front());
          end else begin
            expect_q[0].next_mb_y++;
          end
        end
        if (slot_holders[token.row_slot] != 0) begin
          $error("slot %0d offered while still held", token.row_slot);
        end
        slot_holders[token.row_slot] = CLIENTS;
        if (int'(token.row_slot) > max_slot) begin
          max_slot = int'(token.row_slot);
        end
        for (int c = 0; c < CLIENTS; c++) begin
          client_rows[c].push_back(token);
        end
      end
      row_ready <= chance(row_ready_pct);
    end
  end

  // the three readers
  reader_state_e              state       [CLIENTS];
  frame_t                     row_frame   [CLIENTS];
  int unsigned                word_index  [CLIENTS];
  int unsigned                word_total  [CLIENTS];
  int unsigned                hold_cycles [CLIENTS];
  logic          [WORD_W-1:0] request_word[CLIENTS];

  function automatic rowbuf_addr_t word_address(int unsigned client, row_token_t token,
                                                int unsigned columns, int unsigned index);
    rowbuf_addr_t address;
    int unsigned  lines;
    lines            = (client == CHROMA) ? 8 : 16;
    address.row_slot = token.row_slot;
    // cd and chroma walk macroblock by macroblock, fd walks line by line
    if (client == FD) begin
      address.line = 4'(index / columns);
      address.mb_x = MB_X_W'(index % columns);
    end else begin
      address.line = 4'(index % lines);
      address.mb_x = MB_X_W'(index / lines);
    end
    return address;
  endfunction

  always @(posedge clk) begin
    pending_t     entry;
    rowbuf_addr_t address;
    row_token_t   token;
    frame_t       frame;
    int unsigned  columns;
    bit           taken;
    for (int c = 0; c < CLIENTS; c++) begin
      if (!rst_n || flush) begin
        rb_valid[c]    <= 1'b0;
        rb_addr[c]     <= '0;
        row_release[c] <= 1'b0;
        state[c] = READER_IDLE;
        pending[c].delete();
      end else begin
        row_release[c] <= 1'b0;

        // returned data
        if (rb_data_valid[c]) begin
          last_activity = cycle;
          if (pending[c].size() == 0) begin
            $error("client %0d: data with no request", c);
          end else begin
            entry = pending[c].pop_front();
            words_checked++;
            if (cycle != entry.cycle + READ_LATENCY) begin
              $error("client %0d: data %0d cycles after its request", c, cycle - entry.cycle);
            end
            if (rb_data[c] !== entry.word) begin
              $error("client %0d: word %h, expected %h", c, rb_data[c], entry.word);
            end
          end
        end

        // accepted request
        taken = rb_valid[c] && rb_ready[c];
        if (taken) begin
          pending[c].push_back('{word: request_word[c], cycle: cycle});
          word_index[c]++;
        end

        token   = held_token[c];
        frame   = row_frame[c];
        columns = width_mbs(frame);
        unique case (state[c])
          READER_IDLE: begin
            if (client_rows[c].size() != 0) begin
              token         = client_rows[c].pop_front();
              held_token[c] = token;
              row_frame[c]  = expect_frame(token);
              word_index[c] = 0;
              word_total[c] = width_mbs(row_frame[c]) * ((c == CHROMA) ? 8 : 16);
              state[c]      = READER_REQUEST;
              // readers of a slow frame hold its last row before reading it, and any one
              // reader may lag on any row
              if (token.last_row && row_frame[c].slow_last) begin
                hold_cycles[c] = slow_delay;
              end else if ((c == laggard) && (token.mb_y % 6 == 2)) begin
                hold_cycles[c] = laggard_delay;
              end else if (chance(lag_pct)) begin
                hold_cycles[c] = $urandom_range(lag_max);
              end else begin
                hold_cycles[c] = 0;
              end
            end
          end
          READER_REQUEST: begin
            if (hold_cycles[c] != 0) begin
              hold_cycles[c]--;
            end else if (word_index[c] == word_total[c]) begin
              rb_valid[c] <= 1'b0;
              state[c] = READER_DRAIN;
            end else if (!rb_valid[c] || taken) begin
              if (chance(request_pct)) begin
                address = word_address(c, token, columns, word_index[c]);
                rb_valid[c] <= 1'b1;
                rb_addr[c]  <= address;
                request_word[c] =
                    expected_word(frame, c == CHROMA, token.mb_y, address.line, address.mb_x);
              end else begin
                rb_valid[c] <= 1'b0;
              end
            end
          end
          READER_DRAIN: begin
            // a release may come before the last data has returned
            if ((pending[c].size() == 0) || chance(early_release_pct)) begin
              hold_cycles[c] = $urandom_range(release_delay_max);
              state[c]       = READER_HOLD;
            end
          end
          READER_HOLD: begin
            if (hold_cycles[c] == 0) begin
              row_release[c] <= 1'b1;
              release_token[c] = held_token[c];
              state[c]         = READER_IDLE;
            end else begin
              hold_cycles[c]--;
            end
          end
          default: state[c] = READER_IDLE;
        endcase
      end
    end
  end

  // the frame a token belongs to, looked up by job slot
  function automatic frame_t expect_frame(row_token_t token);
    return job_frame[token.job];
  endfunction

  // bus monitor
  longint unsigned ar_since_error = 0;
  always @(posedge clk) begin
    if (!rst_n && (start_valid && start_ready || row_valid || (rb_ready != '0))) begin
      $error("handshake offered in reset");
    end
    if (rst_n) begin
      if (rvalid && rready) begin
        beats_total     <= beats_total + 1;
        last_beat_cycle <= cycle;
        last_activity = cycle;
      end
      if (read_error) begin
        read_errors <= read_errors + 1;
      end
      if (rvalid && rready && rresp[1]) begin
        error_beats <= error_beats + 1;
        if (flush) flush_error_beats <= flush_error_beats + 1;
      end
      if (read_error != (rvalid && rready && rresp[1])) begin
        $error("cycle %0d: read error %0b with RRESP %b, RVALID %0b, RREADY %0b", cycle,
               read_error, rresp, rvalid, rready);
      end
      if (read_error) begin
        ar_since_error <= 0;
      end else if (arvalid && arready) begin
        ar_since_error <= ar_since_error + 1;
      end
      if (flush && rvalid && !rready) begin
        $error("R beat refused during flush");
      end
      if (flush && idle && (u_mem.outstanding() != 0)) begin
        $error("idle with %0d bursts outstanding", u_mem.outstanding());
      end
    end
  end

  // progress
  always @(posedge clk) begin
    if (rst_n && !flush && ((pending_q.size() != 0) || (expect_q.size() != 0))
        && (cycle > last_activity + STALL_LIMIT)) begin
      $fatal(1, "no progress for %0d cycles", STALL_LIMIT);
    end
  end

  // sequencing helpers
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic addr_t place(int unsigned bytes, int unsigned offset);
    addr_t base;
    base      = next_free + addr_t'(offset);
    next_free = (next_free + addr_t'(bytes + offset + 8191)) & ~addr_t'(4095);
    return base;
  endfunction

  function automatic frame_t new_frame(int unsigned width, int unsigned height,
                                       int unsigned luma_stride, int unsigned chroma_stride,
                                       int unsigned offset = 0, bit slow_last = 1'b0);
    frame_t frame;
    frame.width         = width;
    frame.height        = height;
    frame.luma_stride   = luma_stride;
    frame.chroma_stride = chroma_stride;
    frame.luma_addr     = place(luma_stride * height, offset);
    frame.chroma_addr   = place(chroma_stride * height / 2, offset);
    frame.seed          = ++frame_count;
    frame.slow_last     = slow_last;
    u_mem.load_nv12_pattern(frame.seed, width, height, frame.luma_addr, luma_stride,
                            frame.chroma_addr, chroma_stride);
    return frame;
  endfunction

  task automatic queue_frame(frame_t frame);
    pending_q.push_back(frame);
    last_activity = cycle;
  endtask

  task automatic wait_done();
    while ((pending_q.size() != 0) || (expect_q.size() != 0) || !all_released() || !idle) begin
      step();
    end
  endtask

  function automatic bit all_released();
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (slot_starts[s] != slot_ends[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  // abort as the register block runs it, at least two cycles and until fetch reports idle
  task automatic do_flush();
    flush = 1'b1;
    step(2);
    while (!idle) begin
      step();
    end
    step();
    flush = 1'b0;
    if (u_mem.outstanding() != 0) begin
      $error("flush ended with %0d bursts outstanding", u_mem.outstanding());
    end
  endtask

  task automatic set_traffic(int unsigned latency_min, int unsigned latency_max,
                             int unsigned ar_stall, int unsigned r_stall, int unsigned request,
                             int unsigned row_ready, int unsigned release_delay);
    u_mem.latency_min  = latency_min;
    u_mem.latency_max  = latency_max;
    u_mem.ar_stall_pct = ar_stall;
    u_mem.r_stall_pct  = r_stall;
    request_pct        = request;
    row_ready_pct      = row_ready;
    release_delay_max  = release_delay;
  endtask

  // bus figure of a frame, in beats per 64 cycles
  task automatic measure(frame_t frame, string label, output real rate);
    longint unsigned beats_before;
    longint unsigned cycle_before;
    beats_before = beats_total;
    queue_frame(frame);
    while (beats_total == beats_before) begin
      step();
    end
    cycle_before = cycle;
    beats_before = beats_total;
    wait_done();
    rate = 64.0 * real'(beats_total - beats_before) / real'(last_beat_cycle - cycle_before);
    $display("rate %s: %0dx%0d, %0d outstanding, %0.1f beats per 64 cycles", label, frame.width,
             frame.height, READ_OUTSTANDING, rate);
  endtask

  // scenarios
  task automatic run_mix();
    frame_t wide;
    frame_t narrow;
    $display("mix: strides, odd widths, 4 KB crossings, width change");
    set_traffic(1, 300, 20, 20, 70, 70, 40);
    lag_pct = 15;
    lag_max = 1500;
    // a 1952-byte stride puts line starts at every 16-byte offset of a 4 KB page
    queue_frame(new_frame(1928, 136, 1952, 2080, 48));
    queue_frame(new_frame(24, 18, 64, 48));
    queue_frame(new_frame(16, 16, 16, 16));
    queue_frame(new_frame(32, 8, 48, 32, 4064));
    wait_done();
    set_traffic(1, 40, 10, 10, 90, 90, 20);
    wide   = new_frame(MAX_WIDTH, 64, MAX_WIDTH, MAX_WIDTH, 0, 1'b1);
    narrow = new_frame(32, 48, 32, 32);
    arm_width_change(wide, narrow);
    queue_frame(wide);
    queue_frame(narrow);
    wait_done();
    check_width_change(wide, narrow);
    lag_pct = 0;
  endtask

  task automatic run_narrow();
    frame_t wide;
    frame_t narrow;
    $display("narrow: many slots, odd widths, width change");
    set_traffic(1, 300, 20, 20, 70, 70, 40);
    lag_pct = 15;
    lag_max = 1500;
    queue_frame(new_frame(16, 320, 16, 16));
    queue_frame(new_frame(24, 40, 32, 32, 16));
    queue_frame(new_frame(1912, 20, 1936, 1936, 80));
    queue_frame(new_frame(56, 34, 64, 64));
    wait_done();
    set_traffic(1, 40, 10, 10, 90, 90, 20);
    wide   = new_frame(MAX_WIDTH, 64, MAX_WIDTH + 16, MAX_WIDTH, 0, 1'b1);
    narrow = new_frame(48, 64, 48, 48);
    arm_width_change(wide, narrow);
    queue_frame(wide);
    queue_frame(narrow);
    wait_done();
    check_width_change(wide, narrow);
    lag_pct = 0;
  endtask

  // the narrow frame may not be read before the last row of the wide one is released
  longint unsigned wide_last_release;
  longint unsigned narrow_first_ar;
  addr_t           watch_wide;
  addr_t           watch_narrow;

  always @(posedge clk) begin
    if (row_release[CD] && release_token[CD].last_row && (job_frame[release_token[CD].job].luma_addr
                                                        == watch_wide)) begin
      wide_last_release = cycle;
    end
    if (row_release[FD] && release_token[FD].last_row && (job_frame[release_token[FD].job].luma_addr
                                                        == watch_wide)) begin
      wide_last_release = (cycle > wide_last_release) ? cycle : wide_last_release;
    end
    if (row_release[CHROMA] && release_token[CHROMA].last_row
        && (job_frame[release_token[CHROMA].job].luma_addr == watch_wide)) begin
      wide_last_release = (cycle > wide_last_release) ? cycle : wide_last_release;
    end
    if (arvalid && arready && (araddr == watch_narrow) && (narrow_first_ar == 0)) begin
      narrow_first_ar = cycle;
    end
  end

  task automatic check_width_change(frame_t wide, frame_t narrow);
    if ((wide_last_release == 0) || (narrow_first_ar == 0)) begin
      $error("width change not observed");
    end else if (narrow_first_ar <= wide_last_release) begin
      $error("narrow frame read at %0d, before the wide frame was released at %0d",
             narrow_first_ar, wide_last_release);
    end else begin
      $display("width change: last wide release at %0d, first narrow read at %0d",
               wide_last_release, narrow_first_ar);
    end
  endtask

  task automatic arm_width_change(frame_t wide, frame_t narrow);
    watch_wide        = wide.luma_addr;
    watch_narrow      = narrow.luma_addr;
    wide_last_release = 0;
    narrow_first_ar   = 0;
  endtask

  // one client holds a row while the other two run a whole ring ahead of it
  task automatic run_laggards();
    $display("laggards: each client in turn holds rows past a ring wrap");
    set_traffic(1, 10, 5, 5, 100, 100, 4);
    for (int c = 0; c < CLIENTS; c++) begin
      laggard = c;
      queue_frame(new_frame(64, 384, 64, 64));
      wait_done();
    end
    laggard = -1;
  endtask

  task automatic run_hd();
    $display("hd: 1920x1080 with bottom padding");
    set_traffic(1, 30, 10, 10, 95, 95, 8);
    queue_frame(new_frame(1920, 1080, 1920, 1920));
    queue_frame(new_frame(64, 1080, 64, 64, 32));
    wait_done();
  endtask

  task automatic run_pressure();
    longint unsigned stalls;
    $display("pressure: data faster than the row buffer takes it");
    set_traffic(0, 0, 0, 0, 100, 100, 0);
    early_release_pct = 0;
    stalls            = u_mem.stall_cycles;
    queue_frame(new_frame(256, 64, 256, 256));
    queue_frame(new_frame(128, 96, 128, 128));
    wait_done();
    stalls = u_mem.stall_cycles - stalls;
    $display("pressure: RREADY low on %0d beats", stalls);
    if (stalls == 0) begin
      $error("the beat buffer never filled");
    end
    early_release_pct = 30;
  endtask

  task automatic run_error();
    frame_t          frame;
    longint unsigned errors_before;
    longint unsigned beats_before;
    $display("error: SLVERR in the middle of a frame");
    set_traffic(1, 100, 10, 10, 80, 80, 20);
    frame            = new_frame(256, 96, 256, 256);
    error_row        = 2;
    error_frame_luma = frame.luma_addr;
    error_armed      = 1'b1;
    u_mem.set_error_range(frame.luma_addr + 256 * 37 + 64, frame.luma_addr + 256 * 37 + 80,
                          AXI_RESP_SLVERR);
    errors_before = read_errors;
    beats_before  = error_beats;
    queue_frame(frame);
    queue_frame(new_frame(64, 32, 64, 64));
    while (read_errors == errors_before) begin
      step();
    end
    step(20);
    if (ar_since_error > 1) begin
      $error("%0d bursts issued after the read error", ar_since_error);
    end
    do_flush();
    if (read_errors - errors_before != error_beats - beats_before) begin
      $error("read error high in %0d cycles for %0d error beats", read_errors - errors_before,
             error_beats - beats_before);
    end
    u_mem.clear_error_range();
    error_armed = 1'b0;
    queue_frame(new_frame(48, 32, 48, 48));
    wait_done();
  endtask

  // a whole macroblock row of error beats, some of them taken after the flush has begun
  task automatic run_errors();
    frame_t          frame;
    longint unsigned errors_before;
    longint unsigned beats_before;
    longint unsigned flush_before;
    $display("errors: SLVERR on every luma line of a macroblock row");
    set_traffic(40, 160, 10, 10, 80, 80, 20);
    frame            = new_frame(256, 96, 256, 256);
    error_row        = 2;
    error_frame_luma = frame.luma_addr;
    error_armed      = 1'b1;
    u_mem.set_error_range(frame.luma_addr + 256 * 32, frame.luma_addr + 256 * 48, AXI_RESP_SLVERR);
    errors_before = read_errors;
    beats_before  = error_beats;
    flush_before  = flush_error_beats;
    queue_frame(frame);
    while (read_errors == errors_before) begin
      step();
    end
    step(2);
    do_flush();
    check_errors("row", read_errors - errors_before, error_beats - beats_before,
                 flush_error_beats - flush_before);
    u_mem.clear_error_range();
    error_armed = 1'b0;

    $display("errors: DECERR on every beat that returns during a flush");
    set_traffic(150, 300, 10, 10, 80, 80, 20);
    frame = new_frame(512, 64, 512, 512);
    queue_frame(frame);
    while (u_mem.outstanding() < READ_OUTSTANDING) begin
      step();
    end
    step(5);
    errors_before = read_errors;
    beats_before  = error_beats;
    flush_before  = flush_error_beats;
    u_mem.set_error_range(frame.luma_addr, frame.chroma_addr + 512 * 32, AXI_RESP_DECERR);
    do_flush();
    check_errors("flush", read_errors - errors_before, error_beats - beats_before,
                 flush_error_beats - flush_before);
    u_mem.clear_error_range();
    set_traffic(1, 60, 10, 10, 80, 80, 20);
    queue_frame(new_frame(48, 32, 48, 48));
    wait_done();
  endtask

  task automatic check_errors(string label, longint unsigned cycles, longint unsigned beats,
                              longint unsigned flush_beats);
    $display("errors %s: %0d error beats, %0d during the flush, read error high in %0d cycles",
             label, beats, flush_beats, cycles);
    if (cycles != beats) begin
      $error("read error high in %0d cycles for %0d error beats", cycles, beats);
    end
    if (flush_beats < 2) begin
      $error("%0d error beats during the flush", flush_beats);
    end
  endtask

  task automatic run_abort();
    $display("abort: flush with bursts in flight");
    set_traffic(150, 300, 10, 10, 80, 80, 20);
    queue_frame(new_frame((MAX_WIDTH > 1928) ? 1928 : 1912, 64, 1936, 1936, 16));
    while (u_mem.outstanding() < READ_OUTSTANDING) begin
      step();
    end
    step(5);
    $display("abort: %0d bursts outstanding", u_mem.outstanding());
    do_flush();
    set_traffic(1, 60, 10, 10, 80, 80, 20);
    queue_frame(new_frame(40, 40, 48, 48));
    wait_done();
  endtask

  task automatic run_reset();
    $display("reset: in the middle of traffic");
    set_traffic(20, 200, 10, 10, 80, 80, 20);
    queue_frame(new_frame(512, 64, 512, 512));
    while (tokens_taken == 0 || u_mem.outstanding() < 2) begin
      step();
    end
    step(7);
    pending_q.delete();
    queue_frame(new_frame(72, 48, 80, 80));
    start_in_reset = 1'b1;
    do_reset(3);
    start_in_reset = 1'b0;
    wait_done();
  endtask

  task automatic run_rate();
    real rate;
    $display("rate: 300 cycles of latency, no stalls");
    set_traffic(300, 300, 0, 0, 100, 100, 0);
    early_release_pct = 0;
    measure(new_frame(MAX_WIDTH, 48, MAX_WIDTH, MAX_WIDTH), "wide", rate);
    if ((READ_OUTSTANDING == 8) && (rate < 24.0)) begin
      $error("wide frames need 24 beats per 64 cycles, measured %0.1f", rate);
    end
    measure(new_frame(240, 256, 256, 256), "narrow", rate);
    measure(new_frame(64, 256, 64, 64), "narrow", rate);
    early_release_pct = 30;
  endtask

  // idle once the queue drains, so the gated clock must stop
  task automatic check_quiet();
    longint unsigned edges;
    step(20);
    edges = gated_edges;
    step(2000);
    if (gated_edges != edges) begin
      $error("%0d gated clock edges while idle", gated_edges - edges);
    end
  endtask

  initial begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_starts[s] = 0;
      slot_ends[s]   = 0;
      job_frame[s]   = '{default: 0};
    end
    jobs              = '0;
    wide_last_release = 0;
    narrow_first_ar   = 0;
    watch_wide        = '1;
    watch_narrow      = '1;
    step(4);
    do_reset(6);
    step(4);

    if ($test$plusargs("mix")) run_mix();
    if ($test$plusargs("narrow")) run_narrow();
    if ($test$plusargs("laggards")) run_laggards();
    if ($test$plusargs("hd")) run_hd();
    if ($test$plusargs("pressure")) run_pressure();
    if ($test$plusargs("error")) run_error();
    if ($test$plusargs("errors")) run_errors();
    if ($test$plusargs("abort")) run_abort();
    if ($test$plusargs("reset")) run_reset();
    if ($test$plusargs("rate")) run_rate();
    check_quiet();

    $display("words checked %0d, tokens %0d, frames %0d, highest slot %0d, bursts %0d",
             words_checked, tokens_taken, frames_done, max_slot, u_mem.bursts_issued);
    if ((u_mem.protocol_errors != 0) || (u_mem.stray_beats != 0)) begin
      $error("%0d protocol errors, %0d beats outside the frames", u_mem.protocol_errors,
             u_mem.stray_beats);
    end
    if (words_checked == 0) begin
      $error("no word checked");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
