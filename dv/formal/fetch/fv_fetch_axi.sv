module fv_fetch_axi
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter  int unsigned READ_OUTSTANDING = 2,
    parameter  int unsigned WR_DEPTH         = 2,
    parameter  int unsigned RESPONSE_WAIT    = 3,
    parameter  int unsigned DRAIN_WAIT       = 3,
    parameter  int unsigned WORDS_MAX        = 40,
    parameter  int unsigned BEAT_GAP_MAX     = RESPONSE_WAIT + DRAIN_WAIT + 3,
    localparam int unsigned QUEUE_DEPTH      = READ_OUTSTANDING + 1,
    localparam int unsigned QUEUE_W          = $clog2(QUEUE_DEPTH),
    localparam int unsigned OUTSTANDING_W    = $clog2(READ_OUTSTANDING + 2),
    localparam int unsigned COUNT_W          = 8
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_flush,
    input logic      i_line_valid,
    input line_req_t i_line,
    input logic      i_ar_go,
    input logic      i_r_go,
    input logic      i_r_error,
    input logic      i_wr_go
);

  logic                         idle;
  logic                         busy;
  logic                         read_error;
  logic     [OUTSTANDING_W-1:0] outstanding;
  logic                         line_ready;
  logic                         arvalid;
  logic                         arready;
  logic     [     AXI_ID_W-1:0] arid;
  logic     [       ADDR_W-1:0] araddr;
  logic     [    AXI_LEN_W-1:0] arlen;
  logic     [              2:0] arsize;
  logic     [              1:0] arburst;
  logic     [              3:0] arcache;
  logic     [              2:0] arprot;
  logic                         rvalid;
  logic                         rready;
  logic     [    RD_DATA_W-1:0] rdata;
  logic     [              1:0] rresp;
  logic                         rlast;
  logic                         wr_valid;
  logic                         wr_ready;
  wr_beat_t                     wr_beat;

  alr_fetch_axi #(
      .READ_OUTSTANDING(READ_OUTSTANDING),
      .WR_DEPTH        (WR_DEPTH)
  ) u_axi (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .o_idle       (idle),
      .o_busy       (busy),
      .o_read_error (read_error),
      .o_outstanding(outstanding),
      .i_line_valid (i_line_valid),
      .o_line_ready (line_ready),
      .i_line       (i_line),
      .o_arvalid    (arvalid),
      .i_arready    (arready),
      .o_arid       (arid),
      .o_araddr     (araddr),
      .o_arlen      (arlen),
      .o_arsize     (arsize),
      .o_arburst    (arburst),
      .o_arcache    (arcache),
      .o_arprot     (arprot),
      .i_rvalid     (rvalid),
      .o_rready     (rready),
      .i_rid        ('0),
      .i_rdata      (rdata),
      .i_rresp      (rresp),
      .i_rlast      (rlast),
      .o_wr_valid   (wr_valid),
      .i_wr_ready   (wr_ready),
      .o_wr_beat    (wr_beat)
  );

  logic init_r = 1'b1;

  always @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // the run starts in reset
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // line requests at any word address, lines that do not wrap the position range
  always_comb begin
    if (i_line_valid) begin
      assume (i_line.addr[3:0] == 4'd0);
      assume (i_line.addr[ADDR_W-1:ADDR_W-4] == 4'd0);
      assume (i_line.words != '0);
      assume (32'(i_line.words) <= WORDS_MAX);
      assume (32'(i_line.pos) + 32'(i_line.words) <= 1024);
    end
  end

  logic      line_wait_r = 1'b0;
  line_req_t line_held_r;

  always @(posedge i_clk) begin
    line_wait_r <= i_rst_n && !i_flush && i_line_valid && !line_ready;
    line_held_r <= i_line;
  end

  always_comb begin
    if (line_wait_r && i_rst_n) begin
      assume (i_line_valid && (i_line == line_held_r));
    end
  end

  // an abort lasts until the unit reports idle, as the register block runs it
  logic flush_hold_r = 1'b0;

  always @(posedge i_clk) begin
    flush_hold_r <= i_rst_n && i_flush && !idle;
  end

  always_comb begin
    if (flush_hold_r && i_rst_n) begin
      assume (i_flush);
    end
  end

  // lines whose words are still to be requested
  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [COUNT_W-1:0]    left;
    logic [ROW_SLOT_W-1:0] slot;
    logic [LINE_W-1:0]     line;
    logic [POS_W-1:0]      pos;
  } track_t;

  logic                 cur_valid_r = 1'b0;
  track_t               cur_r;
  logic                 next_valid_r = 1'b0;
  track_t               next_r;
  logic                 line_take;
  logic   [COUNT_W-1:0] ar_beats;
  track_t               taken;

  assign line_take  = i_line_valid && line_ready;
  assign ar_beats   = COUNT_W'(arlen) + 1'b1;
  assign taken.addr = i_line.addr;
  assign taken.left = COUNT_W'(i_line.words);
  assign taken.slot = i_line.slot;
  assign taken.line = i_line.line;
  assign taken.pos  = i_line.pos;

  // subordinate: in order, ARREADY and RVALID within RESPONSE_WAIT cycles, and every beat
  // carries the slot, line and position it must be written to
  typedef struct packed {
    logic [AXI_LEN_W-1:0]  len;
    logic [ROW_SLOT_W-1:0] slot;
    logic [LINE_W-1:0]     line;
    logic [POS_W-1:0]      pos;
  } owed_t;

  owed_t [QUEUE_DEPTH-1:0] queue_r;
  logic  [    QUEUE_W-1:0] queue_head_r = '0;
  logic  [    QUEUE_W-1:0] queue_tail_r = '0;
  logic  [    COUNT_W-1:0] queue_count_r = '0;
  logic                    rvalid_r = 1'b0;
  logic                    rerror_r = 1'b0;
  logic  [    BEATS_W-1:0] beat_r = '0;
  logic  [    COUNT_W-1:0] r_wait_r = '0;
  logic  [    COUNT_W-1:0] ar_wait_r = '0;
  logic  [    COUNT_W-1:0] wr_wait_r = '0;
  logic                    ar_take;
  logic                    r_take;
  logic                    r_done;
  logic                    wr_take;
  logic  [    COUNT_W-1:0] queue_count_next;
  owed_t                   owed;
  owed_t                   head;

  function automatic logic [QUEUE_W-1:0] queue_next(input logic [QUEUE_W-1:0] index);
    return (32'(index) == QUEUE_DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  assign owed.len         = arlen;
  assign owed.slot        = cur_r.slot;
  assign owed.line        = cur_r.line;
  assign owed.pos         = cur_r.pos;
  assign head             = queue_r[queue_head_r];

  assign arready          = i_ar_go || (32'(ar_wait_r) >= RESPONSE_WAIT);
  assign wr_ready         = i_wr_go || (32'(wr_wait_r) >= DRAIN_WAIT);
  assign ar_take          = arvalid && arready;
  assign rvalid           = rvalid_r;
  assign rdata            = RD_DATA_W'({head.slot, head.line, head.pos + POS_W'(beat_r)});
  assign rlast            = (AXI_LEN_W'(beat_r) == head.len);
  assign rresp            = rerror_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign r_take           = rvalid && rready;
  assign r_done           = r_take && rlast;
  assign wr_take          = wr_valid && wr_ready;
  assign queue_count_next = queue_count_r + COUNT_W'(ar_take) - COUNT_W'(r_done);

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
      rvalid_r      <= 1'b0;
      beat_r        <= '0;
      r_wait_r      <= '0;
      ar_wait_r     <= '0;
      wr_wait_r     <= '0;
    end else begin
      if (ar_take) begin
        queue_r[queue_tail_r] <= owed;
        queue_tail_r          <= queue_next(queue_tail_r);
      end
      if (r_take) begin
        beat_r <= rlast ? '0 : beat_r + 1'b1;
        if (rlast) begin
          queue_head_r <= queue_next(queue_head_r);
        end
      end
      queue_count_r <= queue_count_next;

      if (rvalid_r && !r_take) begin
        rvalid_r <= 1'b1;
      end else if ((queue_count_next != '0) && (i_r_go || (32'(r_wait_r) >= RESPONSE_WAIT))) begin
        rvalid_r <= 1'b1;
        rerror_r <= i_r_error;
      end else begin
        rvalid_r <= 1'b0;
      end
      r_wait_r  <= ((queue_count_next != '0) && !rvalid_r) ? r_wait_r + 1'b1 : '0;
      ar_wait_r <= (arvalid && !arready) ? ar_wait_r + 1'b1 : '0;
      wr_wait_r <= (wr_valid && !wr_ready) ? wr_wait_r + 1'b1 : '0;
    end
  end

  // line walk
  always @(posedge i_clk) begin
    logic   valid;
    track_t cur;
    logic   spare_valid;
    if (!i_rst_n || i_flush) begin
      cur_valid_r  <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      valid       = cur_valid_r;
      cur         = cur_r;
      spare_valid = next_valid_r;
      if (ar_take && valid) begin
        cur.addr = cur.addr + ADDR_W'({ar_beats, 4'd0});
        cur.pos  = cur.pos + POS_W'(ar_beats);
        cur.left = cur.left - ar_beats;
        if (cur.left == '0) begin
          valid       = spare_valid;
          cur         = next_r;
          spare_valid = 1'b0;
        end
      end
      if (line_take) begin
        if (!valid) begin
          valid = 1'b1;
          cur   = taken;
        end else begin
          // the engine takes a line only while the one before has at most one burst to go
          if (!init_r) begin
            assert (!spare_valid);
          end
          spare_valid = 1'b1;
          next_r <= taken;
        end
      end
      cur_valid_r  <= valid;
      cur_r        <= cur;
      next_valid_r <= spare_valid;
    end
  end

  // beats kept and not yet written, since the last flush
  logic               error_seen_r = 1'b0;
  logic [COUNT_W-1:0] backlog_r = '0;
  logic               beat_kept;
  logic [COUNT_W-1:0] beat_gap_r = '0;

  assign beat_kept = r_take && !rresp[1] && !error_seen_r && !i_flush;

  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      error_seen_r <= 1'b0;
      backlog_r    <= '0;
    end else begin
      if (r_take && rresp[1]) begin
        error_seen_r <= 1'b1;
      end
      backlog_r <= backlog_r + COUNT_W'(beat_kept) - COUNT_W'(wr_take);
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || (queue_count_r == '0) || r_take) begin
      beat_gap_r <= '0;
    end else begin
      beat_gap_r <= beat_gap_r + 1'b1;
    end
  end

  // address channel held until ready
  logic                 ar_wait_seen_r = 1'b0;
  logic [   ADDR_W-1:0] ar_addr_seen_r;
  logic [AXI_LEN_W-1:0] ar_len_seen_r;

  always @(posedge i_clk) begin
    ar_wait_seen_r <= i_rst_n && arvalid && !arready;
    ar_addr_seen_r <= araddr;
    ar_len_seen_r  <= arlen;
  end

  // lemmas that tie the engine's own state to the harness, so that induction closes
  logic   [QUEUE_DEPTH-1:0] live_r = '0;
  logic                     flush_seen_r = 1'b0;
  track_t                   engine_line;
  logic   [    COUNT_W-1:0] pending_beats;
  burst_t                   pending_burst;

  assign engine_line.addr = u_axi.addr_r;
  assign engine_line.left = COUNT_W'(u_axi.words_r);
  assign engine_line.slot = u_axi.slot_r;
  assign engine_line.line = u_axi.line_r;
  assign engine_line.pos  = u_axi.pos_r;
  assign pending_beats    = COUNT_W'(u_axi.ar_len_r) + 1'b1;
  assign pending_burst    = u_axi.u_bursts.mem_r[queue_tail_r];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      flush_seen_r <= 1'b0;
    end else begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (ar_take && (32'(queue_tail_r) == j)) begin
          live_r[j] <= 1'b1;
        end else if (r_done && (32'(queue_head_r) == j)) begin
          live_r[j] <= 1'b0;
        end
      end
      flush_seen_r <= i_flush;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // line walk
      if (cur_valid_r) begin
        assert ((cur_r.addr[3:0] == 4'd0) && (cur_r.left != '0) && (32'(cur_r.left) <= WORDS_MAX));
      end
      if (next_valid_r) begin
        assert ((next_r.addr[3:0] == 4'd0) && (next_r.left != '0) && (32'(next_r.left) <= WORDS_MAX));
      end
      if (u_axi.line_active_r) begin
        assert ((u_axi.words_r != '0) && (32'(u_axi.words_r) <= WORDS_MAX));
      end
      if (flush_seen_r) begin
        assert (!cur_valid_r && !next_valid_r && !u_axi.line_active_r);
      end
      if (!i_flush && !u_axi.ar_valid_r) begin
        assert ((cur_valid_r == u_axi.line_active_r) && !next_valid_r);
        assert (!cur_valid_r || (cur_r == engine_line));
      end
      if (!i_flush && u_axi.ar_valid_r) begin
        assert (cur_valid_r && (cur_r.addr == u_axi.ar_addr_r));
        assert ((pending_burst.slot == cur_r.slot) && (pending_burst.line == cur_r.line));
        assert ((pending_burst.pos == cur_r.pos) && (pending_burst.len == u_axi.ar_len_r));
        if (cur_r.left == pending_beats) begin
          assert (next_valid_r == u_axi.line_active_r);
          assert (!next_valid_r || (next_r == engine_line));
        end else begin
          assert ((cur_r.left > pending_beats) && u_axi.line_active_r && !next_valid_r);
          assert (cur_r.left == COUNT_W'(u_axi.words_r) + pending_beats);
          assert ((cur_r.addr + ADDR_W'({pending_beats, 4'd0})) == u_axi.addr_r);
          assert ((cur_r.pos + POS_W'(pending_beats)) == u_axi.pos_r);
          assert ((cur_r.slot == u_axi.slot_r) && (cur_r.line == u_axi.line_r));
        end
      end

      // bursts in flight
      assert ((32'(queue_head_r) < QUEUE_DEPTH) && (32'(queue_tail_r) < QUEUE_DEPTH));
      assert (32'(queue_count_r) <= READ_OUTSTANDING);
      assert (32'(queue_tail_r) == ((32'(queue_head_r) + 32'(queue_count_r) >= QUEUE_DEPTH)
                                    ? 32'(queue_head_r) + 32'(queue_count_r) - QUEUE_DEPTH
                                    : 32'(queue_head_r) + 32'(queue_count_r)));
      assert (queue_head_r == u_axi.u_bursts.rd_ptr_r);
      assert (u_axi.u_bursts.wr_ptr_r == (u_axi.ar_valid_r ? queue_next(
          queue_tail_r
      ) : queue_tail_r));
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        logic   [QUEUE_W:0] offset;
        burst_t             entry;
        offset = (j >= 32'(queue_head_r)) ? (QUEUE_W + 1)'(j - 32'(queue_head_r))
                                         : (QUEUE_W + 1)'(j + QUEUE_DEPTH - 32'(queue_head_r));
        assert (live_r[j] == (32'(offset) < 32'(queue_count_r)));
        entry = u_axi.u_bursts.mem_r[j];
        if (live_r[j]) begin
          assert ((entry.slot == queue_r[j].slot) && (entry.line == queue_r[j].line));
          assert ((entry.pos == queue_r[j].pos) && (AXI_LEN_W'(entry.len) == queue_r[j].len));
        end
      end
      assert (u_axi.beat_r == beat_r);
      if (queue_count_r != '0) begin
        assert (AXI_LEN_W'(beat_r) <= head.len);
      end else begin
        assert (beat_r == '0);
      end
      assert (!rvalid_r || (queue_count_r != '0));

      // beats waiting for the row buffer
      assert (32'(u_axi.u_beats.wr_ptr_r) ==
              ((32'(u_axi.u_beats.rd_ptr_r) + 32'(u_axi.u_beats.count_r) >= WR_DEPTH)
               ? 32'(u_axi.u_beats.rd_ptr_r) + 32'(u_axi.u_beats.count_r) - WR_DEPTH
               : 32'(u_axi.u_beats.rd_ptr_r) + 32'(u_axi.u_beats.count_r)));
      assert (backlog_r == COUNT_W'(u_axi.u_beats.count_r));
      assert (u_axi.error_r == error_seen_r);
      for (int j = 0; j < WR_DEPTH; j++) begin
        logic     [WR_DEPTH:0] offset;
        wr_beat_t              entry;
        offset = (j >= 32'(u_axi.u_beats.rd_ptr_r)) ? (WR_DEPTH + 1)'(j - 32'(u_axi.u_beats.rd_ptr_r))
                                                    : (WR_DEPTH + 1)'(j + WR_DEPTH - 32'(u_axi.u_beats.rd_ptr_r));
        entry = u_axi.u_beats.mem_r[j];
        if (32'(offset) < 32'(u_axi.u_beats.count_r)) begin
          assert (entry.data[18:0] == {entry.slot, entry.line, entry.pos});
        end
      end

      // subordinate and writer wait counters
      assert (32'(r_wait_r) <= RESPONSE_WAIT + 1);
      assert (32'(ar_wait_r) <= RESPONSE_WAIT + 1);
      assert (32'(wr_wait_r) <= DRAIN_WAIT + 1);
    end
  end

  // properties
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      assert (!arvalid && !rready);
    end
    if (i_rst_n && !init_r) begin
      // no burst lost or duplicated
      assert (32'(outstanding) <= READ_OUTSTANDING);
      assert (32'(outstanding) == 32'(queue_count_r) + 32'(arvalid));
      assert (!idle || ((queue_count_r == '0) && !arvalid));
      assert (!rvalid || (outstanding != '0));

      // bursts
      if (arvalid) begin
        assert (arlen <= AXI_LEN_W'(BURST_BEATS_MAX - 1));
        assert (araddr[3:0] == 4'd0);
        assert ((9'(araddr[11:4]) + 9'(arlen)) < 9'(PAGE_WORDS));
        assert ((arid == '0) && (arsize == FETCH_ARSIZE) && (arburst == AXI_BURST_INCR));
      end
      if (ar_wait_seen_r) begin
        assert (arvalid && (araddr == ar_addr_seen_r) && (arlen == ar_len_seen_r));
      end
      if (ar_take && !i_flush) begin
        assert (cur_valid_r && (araddr == cur_r.addr) && (ar_beats <= cur_r.left));
      end
      if (idle) begin
        assert (!cur_valid_r);
      end

      // every kept beat written once, to the word it was read for
      if (wr_take) begin
        assert (wr_beat.data[18:0] == {wr_beat.slot, wr_beat.line, wr_beat.pos});
      end
      assert (!wr_take || (backlog_r != '0));
      assert (32'(backlog_r) <= WR_DEPTH);
      if (idle) begin
        assert (backlog_r == '0);
      end

      // errors and flush
      assert (read_error == (r_take && rresp[1]));
      if (i_flush) begin
        assert (rready);
      end

      // progress: with a burst owed, a beat is taken at least every BEAT_GAP_MAX cycles
      assert (32'(beat_gap_r) <= BEAT_GAP_MAX);
    end
  end

  // reachability
  always @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (32'(queue_count_r) == READ_OUTSTANDING);
      cover (ar_take && ((9'(araddr[11:4]) + 9'(arlen)) == 9'(PAGE_WORDS - 1)) && (ar_beats < cur_r.left));
      cover (wr_take && (backlog_r == COUNT_W'(WR_DEPTH)) && rvalid && !rready);
      cover (read_error);
      cover (read_error && error_seen_r);
      cover (read_error && i_flush);
      cover (flush_seen_r && !i_flush);
    end
  end

endmodule
