module alr_fetch_axi
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter  int unsigned READ_OUTSTANDING = 8,
    parameter  int unsigned WR_DEPTH         = 4,
    localparam int unsigned OUTSTANDING_W    = $clog2(READ_OUTSTANDING + 2),
    localparam int unsigned WR_COUNT_W       = $clog2(WR_DEPTH + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    output logic                     o_idle,
    output logic                     o_busy,
    output logic                     o_read_error,
    output logic [OUTSTANDING_W-1:0] o_outstanding,

    // lines to fetch
    input  logic      i_line_valid,
    output logic      o_line_ready,
    input  line_req_t i_line,

    // axi4 read manager
    output logic                 o_arvalid,
    input  logic                 i_arready,
    output logic [ AXI_ID_W-1:0] o_arid,
    output logic [   ADDR_W-1:0] o_araddr,
    output logic [AXI_LEN_W-1:0] o_arlen,
    output logic [          2:0] o_arsize,
    output logic [          1:0] o_arburst,
    output logic [          3:0] o_arcache,
    output logic [          2:0] o_arprot,
    input  logic                 i_rvalid,
    output logic                 o_rready,
    input  logic [ AXI_ID_W-1:0] i_rid,
    input  logic [RD_DATA_W-1:0] i_rdata,
    input  logic [          1:0] i_rresp,
    input  logic                 i_rlast,

    // beats towards the row buffer
    output logic     o_wr_valid,
    input  logic     i_wr_ready,
    output wr_beat_t o_wr_beat
);

  localparam int unsigned PAGE_W = $clog2(PAGE_WORDS) + 1;

  // line being split into bursts
  logic                         line_active_r;
  logic     [       ADDR_W-1:0] addr_r;
  logic     [       MB_X_W-1:0] words_r;
  logic     [        POS_W-1:0] pos_r;
  logic     [   ROW_SLOT_W-1:0] slot_r;
  logic     [       LINE_W-1:0] line_r;
  logic     [       BYTE_W-1:0] last_bytes_r;
  logic                         row_end_r;

  // address channel
  logic                         ar_valid_r;
  logic     [       ADDR_W-1:0] ar_addr_r;
  logic     [      BEATS_W-1:0] ar_len_r;

  // data channel
  logic     [      BEATS_W-1:0] beat_r;
  logic                         error_r;

  logic     [       PAGE_W-1:0] page_left;
  logic     [       MB_X_W-1:0] beats;
  logic                         last_burst;
  logic                         stop;
  logic                         issue;
  logic                         line_take;
  burst_t                       burst;
  logic                         burst_free;
  logic                         issue_open;
  logic                         burst_ready;
  logic                         head_valid;
  burst_t                       head;
  logic     [OUTSTANDING_W-1:0] outstanding;
  logic                         r_take;
  logic                         r_error;
  logic                         r_last;
  logic                         head_last_beat;
  logic                         wr_push;
  logic                         wr_ready;
  wr_beat_t                     wr_beat;
  logic     [   WR_COUNT_W-1:0] wr_count;

  // burst length
  assign page_left = PAGE_W'(PAGE_WORDS) - PAGE_W'(addr_r[11:4]);

  always_comb begin
    beats = MB_X_W'(BURST_BEATS_MAX);
    if (words_r < beats) begin
      beats = words_r;
    end
    if (MB_X_W'(page_left) < beats) begin
      beats = MB_X_W'(page_left);
    end
  end

  assign last_burst   = (beats == words_r);

  // issue
  assign stop         = i_flush || error_r || r_error;
  // a burst may issue in the cycle the oldest one retires
  assign burst_free   = (32'(outstanding) < READ_OUTSTANDING) || r_last;
  assign issue        = line_active_r && !stop && burst_free && (!ar_valid_r || i_arready);
  assign o_line_ready = !stop && (!line_active_r || (issue && last_burst));
  assign line_take    = i_line_valid && o_line_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_active_r <= 1'b0;
    end else if (line_take) begin
      line_active_r <= 1'b1;
    end else if (issue && last_burst) begin
      line_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_take) begin
      addr_r       <= i_line.addr;
      words_r      <= i_line.words;
      pos_r        <= i_line.pos;
      slot_r       <= i_line.slot;
      line_r       <= i_line.line;
      last_bytes_r <= i_line.last_bytes;
      row_end_r    <= i_line.row_end;
    end else if (issue) begin
      addr_r  <= addr_r + ADDR_W'({beats, 4'b0000});
      words_r <= words_r - beats;
      pos_r   <= pos_r + POS_W'(beats);
    end
  end

  // address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (issue) begin
      ar_valid_r <= 1'b1;
    end else if (i_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      ar_addr_r <= addr_r;
      ar_len_r  <= BEATS_W'(beats - 1'b1);
    end
  end

  assign o_arvalid        = ar_valid_r && i_rst_n;
  assign o_arid           = FETCH_ARID;
  assign o_araddr         = ar_addr_r;
  assign o_arlen          = AXI_LEN_W'(ar_len_r);
  assign o_arsize         = FETCH_ARSIZE;
  assign o_arburst        = AXI_BURST_INCR;
  assign o_arcache        = FETCH_ARCACHE;
  assign o_arprot         = FETCH_ARPROT;

  // bursts in flight
  assign burst.slot       = slot_r;
  assign burst.line       = line_r;
  assign burst.pos        = pos_r;
  assign burst.len        = BEATS_W'(beats - 1'b1);
  assign burst.line_end   = last_burst;
  assign burst.last_bytes = last_bytes_r;
  assign burst.row_end    = row_end_r && last_burst;

  // a flush must not drop this queue, it counts the bursts still owed by the interconnect
  alr_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(READ_OUTSTANDING + 1)
  ) u_bursts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(issue),
      .o_ready(burst_ready),
      .i_data (burst),
      .o_valid(head_valid),
      .i_ready(r_last),
      .o_data (head),
      .o_count(outstanding)
  );

  assign o_outstanding  = outstanding;

  // data channel
  assign o_rready       = i_rst_n && (i_flush || error_r || wr_ready);
  assign r_take         = i_rvalid && o_rready;
  assign r_last         = r_take && i_rlast;
  assign r_error        = r_take && i_rresp[1];
  assign o_read_error   = r_error;
  assign head_last_beat = (beat_r == head.len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (r_take) begin
      beat_r <= i_rlast ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      error_r <= 1'b0;
    end else if (r_error) begin
      error_r <= 1'b1;
    end
  end

  // beats into the write queue
  assign wr_push          = r_take && !i_flush && !error_r && !i_rresp[1];
  assign wr_beat.data     = i_rdata;
  assign wr_beat.slot     = head.slot;
  assign wr_beat.line     = head.line;
  assign wr_beat.pos      = head.pos + POS_W'(beat_r);
  assign wr_beat.pad_from = (head.line_end && head_last_beat) ? head.last_bytes : '0;
  assign wr_beat.row_end  = head.row_end && head_last_beat;

  alr_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(WR_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(wr_push),
      .o_ready(wr_ready),
      .i_data (wr_beat),
      .o_valid(o_wr_valid),
      .i_ready(i_wr_ready),
      .o_data (o_wr_beat),
      .o_count(wr_count)
  );

  // only the error bit of the response matters
  logic unused_rresp;
  assign unused_rresp = i_rresp[0];

  // status
  assign o_idle = !line_active_r && (outstanding == '0) && (wr_count == '0);
  // Bursts in flight and a stalled address need no clock, because the handshake wakes the
  // unit. A queued beat, a line offered to an idle engine and a burst with a free slot ask for
  // the clock whether or not they go ahead, so that o_busy waits neither for the row buffer
  // arbiter nor for the abort and read data checks behind the issue.
  assign issue_open = line_active_r && (32'(outstanding) < READ_OUTSTANDING)
      && (!ar_valid_r || i_arready);
  assign o_busy = (i_line_valid && !line_active_r) || issue_open || (o_arvalid && i_arready)
      || r_take || o_wr_valid || i_flush;

`ifndef SYNTHESIS
  // bursts owed by the interconnect, counted at the ports
  logic [OUTSTANDING_W:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + (OUTSTANDING_W + 1)'(o_arvalid && i_arready) - (OUTSTANDING_W + 1)'(r_last);
    end
  end

  a_burst_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(outstanding) == 32'(owed_r) + 32'(ar_valid_r))
  else $error("%0d bursts queued, %0d owed", outstanding, owed_r);

  a_error_beat_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_error |-> !wr_push)
  else $error("error beat written to the row buffer");

  a_outstanding_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding) <= READ_OUTSTANDING)
  else $error("more than %0d bursts outstanding", READ_OUTSTANDING);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> burst_ready)
  else $error("burst queue overflow");

  a_ar_pending_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_valid_r |-> outstanding != '0)
  else $error("address request without a queued burst");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ))
  else $error("ARVALID or its payload changed before ARREADY");

  a_ar_no_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> (9'(o_araddr[11:4]) + 9'(o_arlen)) < 9'(PAGE_WORDS))
  else $error("burst at %h crosses 4 KB", o_araddr);

  a_ar_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arvalid |-> o_araddr[3:0] == 4'd0)
  else $error("burst address %h not word aligned", o_araddr);

  a_r_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> head_valid)
  else $error("read data with no burst outstanding");

  a_line_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_active_r |-> words_r != '0)
  else $error("line active with no words left");

  a_beat_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid ? (beat_r <= head.len) : (beat_r == '0))
  else $error("beat %0d outside its burst", beat_r);

  a_rlast_at_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_take && head_valid |-> i_rlast == head_last_beat)
  else $error("RLAST at beat %0d of a %0d-beat burst", beat_r, head.len + 1);

  a_beat_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_push |-> wr_ready && r_take)
  else $error("beat pushed without a data handshake");

  a_rready_when_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> o_rready)
  else $error("RREADY low during flush");

  a_idle_nothing_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_arvalid && !head_valid)
  else $error("idle with a burst outstanding");

  a_rid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> i_rid == FETCH_ARID)
  else $error("read data with ID %0d", i_rid);
`endif

endmodule
