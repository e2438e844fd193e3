module alr_nal_axi
  import alr_pkg::*;
  import alr_nal_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic [31:0] i_ring_size,
    input logic [31:0] i_ring_rdptr,
    input logic        i_ring_rdptr_moved,
    input logic        i_restart,
    input logic        i_sync,

    input logic [JOB_SLOTS-1:0] i_cap_reached,

    input  logic   i_chunk_valid,
    output logic   o_chunk_pop,
    input  chunk_t i_chunk,

    input  logic  i_beat_valid,
    output logic  o_beat_pop,
    input  beat_t i_beat,

    input  logic   i_frame_valid,
    output logic   o_frame_pop,
    input  frame_t i_frame,

    output logic [31:0] o_wrptr,
    output logic [31:0] o_committed,
    output logic        o_claimed,
    output logic        o_drained,
    output logic        o_busy,

    output logic          o_report_valid,
    output frame_report_t o_report,
    output logic          o_write_error,

    output logic                   o_awvalid,
    input  logic                   i_awready,
    output logic [   AXI_ID_W-1:0] o_awid,
    output logic [     ADDR_W-1:0] o_awaddr,
    output logic [  AXI_LEN_W-1:0] o_awlen,
    output logic [            2:0] o_awsize,
    output logic [            1:0] o_awburst,
    output logic [            3:0] o_awcache,
    output logic [            2:0] o_awprot,
    output logic                   o_wvalid,
    input  logic                   i_wready,
    output logic [  WR_DATA_W-1:0] o_wdata,
    output logic [WR_DATA_W/8-1:0] o_wstrb,
    output logic                   o_wlast,
    input  logic                   i_bvalid,
    output logic                   o_bready,
    input  logic [   AXI_ID_W-1:0] i_bid,
    input  logic [            1:0] i_bresp
);

  localparam int unsigned PENDING_W = $clog2(OUTSTANDING + 1);
  localparam logic [AXI_ID_W-1:0] WRITE_ID = '0;
  localparam logic [3:0] WRITE_CACHE = 4'b0011;
  localparam logic [2:0] WRITE_PROT = 3'b000;
  localparam logic [2:0] WRITE_SIZE = 3'($clog2(BEAT_BYTES));

  typedef struct packed {
    logic [31:0]              end_offset;
    logic [CHUNK_BYTES_W-1:0] bytes;
  } burst_t;

  // address channel
  logic                              aw_valid_r;
  logic          [       ADDR_W-1:0] aw_addr_r;
  logic          [CHUNK_BEATS_W-1:0] aw_beats_r;
  burst_t                            aw_burst_r;
  logic          [             31:0] issue_offset_r;
  logic          [              1:0] hold_r;
  logic          [             31:0] gap_r;
  logic          [             31:0] free_r;
  logic          [             31:0] rdptr_r;
  logic          [             31:0] gap;
  logic                              rdptr_moved;
  logic                              free_stale_r;
  logic                              free_ok;
  logic                              issue;
  logic                              aw_done;
  logic          [    PENDING_W-1:0] pending;

  // bursts waiting for data and response
  logic                              wq_ready;
  logic                              wq_valid;
  logic                              wq_pop;
  logic          [CHUNK_BEATS_W-1:0] wq_beats;
  logic                              bq_ready;
  logic                              bq_valid;
  burst_t                            bq_head;
  logic          [    PENDING_W-1:0] bq_count;
  logic          [    PENDING_W-1:0] wq_count;

  // data channel
  logic                              w_valid_r;
  logic          [    WR_DATA_W-1:0] w_data_r;
  logic          [   BEAT_BYTES-1:0] w_strb_r;
  logic                              w_last_r;
  logic                              w_active_r;
  logic          [CHUNK_BEATS_W-1:0] w_left_r;
  logic                              w_load;
  logic          [CHUNK_BEATS_W-1:0] w_left;

  // responses and reports
  logic                              b_take;
  logic          [             31:0] wrptr_r;
  logic          [             31:0] committed_r;
  logic                              write_error_r;
  logic                              report_valid_r;
  frame_report_t                     report_r;
  logic                              frame_written;
  logic                              frame_done;
  logic                              unused_bresp;
  logic                              unused_wq_count;

  assign pending     = bq_count + PENDING_W'(aw_valid_r);

  // free bytes between the issue point and the host read pointer, one byte kept empty
  assign gap         = i_ring_rdptr + ~issue_offset_r;

  // The wake-up takes the registered move pulse of alr_regs and not this compare, so that no
  // path runs from i_ring_rdptr to o_busy. The compare only keeps the clock for the cycle after.
  assign rdptr_moved = i_ring_rdptr != rdptr_r;

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid) begin
      gap_r   <= gap;
      free_r  <= gap_r[31] ? gap_r + i_ring_size : gap_r;
      rdptr_r <= i_ring_rdptr;
    end
  end

  // the clock stops while a chunk waits for ring space, so a move of the read pointer must wake
  // the unit for the two cycles in which the free count catches up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_stale_r <= 1'b0;
    end else begin
      free_stale_r <= i_chunk_valid && rdptr_moved;
    end
  end

  assign free_ok = free_r >= 32'(i_chunk.bytes);
  assign issue = i_chunk_valid && !aw_valid_r && (hold_r == '0) && free_ok
      && (32'(pending) < OUTSTANDING) && wq_ready && bq_ready && !i_flush;
  assign aw_done = aw_valid_r && i_awready;
  assign o_chunk_pop = issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r     <= 1'b0;
      issue_offset_r <= '0;
      hold_r         <= 2'd2;
    end else begin
      if (issue) begin
        aw_valid_r <= 1'b1;
      end else if (aw_done) begin
        aw_valid_r <= 1'b0;
      end
      if (i_restart) begin
        issue_offset_r <= '0;
      end else if (i_sync) begin
        issue_offset_r <= wrptr_r;
      end else if (issue) begin
        issue_offset_r <= i_chunk.end_offset;
      end
      // the free count trails the issue point by two cycles
      if (!i_chunk_valid || issue || i_restart || i_sync) begin
        hold_r <= 2'd2;
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_addr_r             <= i_chunk.addr;
      aw_beats_r            <= i_chunk.beats;
      aw_burst_r.end_offset <= i_chunk.end_offset;
      aw_burst_r.bytes      <= i_chunk.bytes;
    end
  end

  // The data of a burst is queued when its address is issued, because a subordinate may wait
  // for write data before it takes the address.
  alr_fifo #(
      .WIDTH(CHUNK_BEATS_W),
      .DEPTH(OUTSTANDING)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(issue),
      .o_ready(wq_ready),
      .i_data (i_chunk.beats),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_beats),
      .o_count(wq_count)
  );

  alr_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(OUTSTANDING)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(aw_done),
      .o_ready(bq_ready),
      .i_data (aw_burst_r),
      .o_valid(bq_valid),
      .i_ready(b_take),
      .o_data (bq_head),
      .o_count(bq_count)
  );

  // write data, one beat per cycle from the bursts in issue order
  assign w_load     = (!w_valid_r || i_wready) && i_beat_valid && (w_active_r || wq_valid);
  assign wq_pop     = w_load && !w_active_r;
  assign o_beat_pop = w_load;
  assign w_left     = w_active_r ? w_left_r : wq_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r  <= 1'b0;
      w_active_r <= 1'b0;
      w_left_r   <= '0;
    end else begin
      if (w_load) begin
        w_valid_r  <= 1'b1;
        w_left_r   <= w_left - 1'b1;
        w_active_r <= w_left != CHUNK_BEATS_W'(1);
      end else if (i_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_data_r <= i_beat.data;
      w_strb_r <= i_beat.strb;
      w_last_r <= w_left == CHUNK_BEATS_W'(1);
    end
  end

  // write responses move the pointer
  assign b_take          = i_bvalid && o_bready;
  assign frame_written   = $signed(committed_r - i_frame.end_position) >= 0;
  assign frame_done      = i_frame_valid && frame_written && !i_flush;
  assign unused_bresp    = i_bresp[0];
  assign unused_wq_count = ^wq_count;
  assign o_frame_pop     = frame_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      wrptr_r     <= '0;
      committed_r <= '0;
    end else if (b_take) begin
      wrptr_r     <= bq_head.end_offset;
      committed_r <= committed_r + 32'(bq_head.bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_error_r  <= 1'b0;
      report_valid_r <= 1'b0;
    end else begin
      write_error_r  <= b_take && i_bresp[1];
      report_valid_r <= frame_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_done) begin
      report_r.job          <= i_frame.job;
      report_r.start_offset <= i_frame.start_offset;
      report_r.bytes        <= i_frame.bytes;
      report_r.status       <= i_cap_reached[i_frame.job] ? FRAME_CAP_REACHED : FRAME_COMPLETE;
    end
  end

  // no valid and no ready while the reset is held
  assign o_awvalid = aw_valid_r && i_rst_n;
  assign o_awid = WRITE_ID;
  assign o_awaddr = aw_addr_r;
  assign o_awlen = AXI_LEN_W'(aw_beats_r - 1'b1);
  assign o_awsize = WRITE_SIZE;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = WRITE_CACHE;
  assign o_awprot = WRITE_PROT;
  assign o_wvalid = w_valid_r && i_rst_n;
  assign o_wdata = w_data_r;
  assign o_wstrb = w_strb_r;
  assign o_wlast = w_last_r;
  assign o_bready = i_rst_n;

  assign o_wrptr = wrptr_r;
  assign o_committed = committed_r;
  assign o_claimed = aw_valid_r || wq_valid || w_active_r;
  assign o_drained = !aw_valid_r && !bq_valid && !wq_valid && !w_active_r && !w_valid_r;
  assign o_busy = issue || aw_done || w_load || (w_valid_r && i_wready) || b_take || frame_done
      || report_valid_r || write_error_r || i_restart || i_sync
      || (i_chunk_valid && ((hold_r != '0) || i_ring_rdptr_moved || free_stale_r))
      || (!i_chunk_valid && (hold_r != 2'd2));
  assign o_report_valid = report_valid_r;
  assign o_report = report_r;
  assign o_write_error = write_error_r;

`ifndef SYNTHESIS
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ))
  else $error("write address changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ))
  else $error("write data changed while stalled");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> bq_valid && (i_bid == WRITE_ID))
  else $error("write response without a burst");

  a_data_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_active_r || wq_valid) |-> i_beat_valid || w_valid_r)
  else $error("burst issued before its beats");

  a_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending) <= OUTSTANDING)
  else $error("%0d bursts pending", pending);

  // bytes from the issue point up to, and not including, the byte before the read pointer
  logic [32:0] free_now;
  assign free_now = (i_ring_rdptr > issue_offset_r) ? 33'(i_ring_rdptr - issue_offset_r - 1)
                                                   : 33'(i_ring_size) + i_ring_rdptr - issue_offset_r - 1;

  a_free_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    issue |-> free_now >= 33'(i_chunk.bytes))
  else $error("burst would overrun the host read pointer");

  // a move seen by the compare once the hold has ended must have come with its pulse
  a_rdptr_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chunk_valid && (hold_r == '0) && rdptr_moved |-> i_ring_rdptr_moved)
  else $error("read pointer moved without its pulse");

  a_no_issue_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !issue)
  else $error("burst issued during an abort");

  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> o_drained)
  else $error("ring restarted with bursts in flight");
`endif

endmodule
