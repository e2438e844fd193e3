module alr_nal
  import alr_pkg::*;
  import alr_nal_pkg::*;
#(
    parameter int unsigned WRITE_OUTSTANDING = 4,
    parameter int unsigned BEAT_FIFO_DEPTH   = 32,
    parameter int unsigned CHUNK_FIFO_DEPTH  = 8,
    parameter int unsigned FRAME_FIFO_DEPTH  = 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    output logic o_idle,
    output logic o_busy,

    input job_t [JOB_SLOTS-1:0] i_jobs,

    input  logic      i_out_valid,
    output logic      o_out_ready,
    input  out_item_t i_out_item,

    input  logic [ADDR_W-1:0] i_ring_base,
    input  logic [      31:0] i_ring_size,
    input  logic [      31:0] i_ring_rdptr,
    input  logic              i_ring_rdptr_moved,
    input  logic              i_ring_restart,
    output logic [      31:0] o_ring_wrptr,

    output logic          o_report_valid,
    output frame_report_t o_report,
    output logic          o_write_error,

    output logic                       o_cap_valid,
    input  logic                       i_cap_ready,
    output cap_count_t                 o_cap,
    input  logic       [JOB_SLOTS-1:0] i_cap_reached,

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

  localparam int unsigned EXCESS_W = CAP_EXCESS_W;
  localparam int unsigned BINS_W = 34;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HEADER,
    ST_DATA,
    ST_PAD_SUM,
    ST_PAD_EXCESS,
    ST_PAD,
    ST_END
  } state_e;

  state_e                                       state_r;
  state_e                                       state_nxt;
  logic        [                     JOB_W-1:0] job_r;
  logic                                         first_in_frame_r;
  logic                                         last_in_frame_r;

  // bin limit of the picture
  logic        [                    BINS_W-1:0] frame_bins_r;
  logic        [                  EXCESS_W-1:0] mbs_term_r;
  logic        [                  EXCESS_W-1:0] bins_term_r;
  logic        [                  EXCESS_W-1:0] bytes_term_r;
  logic        [                  EXCESS_W-1:0] excess_r;
  logic                                         word_half_r;
  logic        [                          31:0] vcl_bytes;
  logic        [                          31:0] frame_bytes;
  logic                                         slice_end;

  // stream count at each macroblock end
  logic                                         mark_take;
  logic        [                 MB_ADDR_W-1:0] mark_mb_r;
  logic        [                          31:0] mark_tail_r;
  logic        [                    BINS_W-1:0] mark_bins_r;
  logic                                         mark_leave;
  logic                                         cap_free;
  logic                                         cap_stage_valid_r;
  logic                                         cap_stage_move;
  logic        [                     JOB_W-1:0] cap_job_r;
  logic        [                 MB_ADDR_W-1:0] cap_mb_r;
  logic        [                          31:0] cap_bytes_r;
  logic        [                          31:0] cap_tail_r;
  logic        [                    BINS_W+1:0] cap_triple_bins_r;
  logic        [                          31:0] cap_nal_bytes_r;
  logic                                         cap_valid_r;
  cap_count_t                                   cap_r;

  logic                                         header_start;
  logic                                         header_idle;
  logic                                         header_busy;
  logic                                         header_valid;
  logic                                         header_ready;
  nal_bytes_t                                   header_bytes;
  logic                                         escape_valid;
  logic                                         escape_ready;
  nal_bytes_t                                   escape_in;
  logic                                         ring_valid;
  logic                                         ring_ready;
  logic                                         ring_skip;
  logic                                         beat_input_ready;
  ring_bytes_t                                  ring_bytes;

  logic                                         beat_push;
  logic                                         beat_ready;
  beat_t                                        beat_in;
  logic                                         beat_valid;
  logic                                         beat_pop;
  beat_t                                        beat_head;
  logic                                         beat_flush;
  logic                                         chunk_push;
  logic                                         chunk_ready;
  chunk_t                                       chunk_in;
  logic                                         chunk_valid;
  logic                                         chunk_pop;
  chunk_t                                       chunk_head;
  logic                                         frame_push;
  logic                                         frame_ready;
  frame_t                                       frame_in;
  logic                                         frame_valid;
  logic                                         frame_pop;
  frame_t                                       frame_head;
  logic        [ $clog2(BEAT_FIFO_DEPTH+1)-1:0] beat_count;
  logic        [$clog2(CHUNK_FIFO_DEPTH+1)-1:0] chunk_count;
  logic        [$clog2(FRAME_FIFO_DEPTH+1)-1:0] frame_count;

  logic        [                          31:0] committed;
  logic                                         claimed;
  logic                                         drained;
  logic                                         sync;
  logic                                         axi_busy;
  logic                                         pad_left;

  // slice sequencing
  assign header_start = (state_r == ST_IDLE) && i_out_valid && (i_out_item.kind == OUT_SLICE_START)
      && !i_flush;
  assign slice_end = (state_r == ST_DATA) && i_out_valid && escape_ready
      && (i_out_item.kind == OUT_SLICE_END);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (header_start) begin
          state_nxt = ST_HEADER;
        end
      end
      ST_HEADER: begin
        if (header_idle) begin
          state_nxt = ST_DATA;
        end
      end
      ST_DATA: begin
        if (slice_end) begin
          state_nxt = last_in_frame_r ? ST_PAD_SUM : ST_IDLE;
        end
      end
      ST_PAD_SUM: begin
        state_nxt = ST_PAD_EXCESS;
      end
      ST_PAD_EXCESS: begin
        state_nxt = ST_PAD;
      end
      ST_PAD: begin
        if ($signed(excess_r) <= 0) begin
          state_nxt = ST_END;
        end
      end
      default: begin
        if (escape_ready) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_start) begin
      job_r <= i_out_item.slice.job;
      first_in_frame_r <= i_out_item.slice.first_in_frame;
      last_in_frame_r <= i_out_item.slice.last_in_frame;
      mbs_term_r <= EXCESS_W'({i_jobs[i_out_item.slice.job].frame_mbs, 8'b0})
          + EXCESS_W'({i_jobs[i_out_item.slice.job].frame_mbs, 5'b0});
    end
  end

  // a picture whose bins exceed 32 / 3 per byte plus 96 per macroblock gets cabac_zero_words,
  // one per 96 of excess in 3 * bins - 32 * bytes - 288 * macroblocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_bins_r <= '0;
    end else if (slice_end) begin
      frame_bins_r <= (first_in_frame_r ? '0 : frame_bins_r) + BINS_W'(i_out_item.bin_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_PAD_SUM) begin
      bins_term_r  <= EXCESS_W'(frame_bins_r) + EXCESS_W'({frame_bins_r, 1'b0});
      bytes_term_r <= EXCESS_W'({vcl_bytes, 5'b0}) + mbs_term_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      word_half_r <= 1'b0;
    end else if ((state_r == ST_PAD) && ($signed(excess_r) > 0) && escape_ready) begin
      word_half_r <= !word_half_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_PAD_EXCESS) begin
      excess_r <= bins_term_r - bytes_term_r;
    end else if ((state_r == ST_PAD) && ($signed(
            excess_r
        ) > 0) && escape_ready && word_half_r) begin
      excess_r <= excess_r - EXCESS_W'(96);
    end
  end

  assign o_out_ready = !i_flush && ((state_r == ST_IDLE) || ((state_r == ST_DATA) && escape_ready));

  alr_nal_hdr u_hdr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_start(header_start),
      .i_slice(i_out_item.slice),
      .i_job  (i_jobs[i_out_item.slice.job]),
      .o_idle (header_idle),
      .o_busy (header_busy),
      .o_valid(header_valid),
      .i_ready(header_ready),
      .o_bytes(header_bytes)
  );

  // headers, then the coder's bytes, into one escaped stream
  always_comb begin
    escape_in     = '0;
    escape_in.job = job_r;
    escape_valid  = 1'b0;
    header_ready  = 1'b0;
    unique case (state_r)
      ST_HEADER: begin
        escape_in    = header_bytes;
        escape_valid = header_valid;
        header_ready = escape_ready;
      end
      ST_DATA: begin
        escape_valid = i_out_valid && (i_out_item.kind != OUT_SLICE_START) && !i_flush;
        if ((i_out_item.kind == OUT_DATA) || (i_out_item.kind == OUT_MB_MARK)) begin
          escape_in.count = i_out_item.count;
          escape_in.data  = i_out_item.data;
          escape_in.mark  = i_out_item.kind == OUT_MB_MARK;
          escape_in.vcl   = 1'b1;
        end else begin
          escape_in.slice_end = 1'b1;
        end
      end
      // each word goes out escaped, as 00 00 03
      ST_PAD: begin
        escape_valid      = $signed(excess_r) > 0;
        escape_in.raw     = 1'b1;
        escape_in.count   = word_half_r ? 2'd1 : 2'd2;
        escape_in.data[0] = word_half_r ? 8'h03 : 8'h00;
      end
      ST_END: begin
        escape_valid        = 1'b1;
        escape_in.frame_end = 1'b1;
      end
      default: ;
    endcase
  end

  alr_nal_epb u_epb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_valid      (escape_valid),
      .o_ready      (escape_ready),
      .i_bytes      (escape_in),
      .o_valid      (ring_valid),
      .i_ready      (ring_ready),
      .o_bytes      (ring_bytes),
      .o_vcl_bytes  (vcl_bytes),
      .o_frame_bytes(frame_bytes)
  );

  // slice end markers that close no frame carry nothing further
  assign ring_skip = ring_valid && (ring_bytes.count == '0) && !ring_bytes.frame_end;
  assign ring_ready = (ring_skip || beat_input_ready) && (!ring_bytes.mark || cap_free);

  // The rest of a macroblock mark waits beside the escaper, which holds one item at a time.
  // Its counts are read from the escaper while the mark is in its output register.
  assign mark_take = (state_r == ST_DATA) && i_out_valid && escape_ready
      && (i_out_item.kind == OUT_MB_MARK) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (mark_take) begin
      mark_mb_r   <= i_out_item.mb_addr;
      mark_tail_r <= i_out_item.tail;
      mark_bins_r <= (first_in_frame_r ? '0 : frame_bins_r) + BINS_W'(i_out_item.bin_count);
    end
  end

  // E(j) = 3 * G(j) - 32 * X(j) takes two stages, the first forming 3 * G(j)
  assign mark_leave     = ring_valid && ring_bytes.mark && ring_ready;
  assign cap_free       = !cap_stage_valid_r || !cap_valid_r;
  assign cap_stage_move = cap_stage_valid_r && (!cap_valid_r || i_cap_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cap_stage_valid_r <= 1'b0;
      cap_valid_r       <= 1'b0;
    end else begin
      if (mark_leave) begin
        cap_stage_valid_r <= 1'b1;
      end else if (cap_stage_move) begin
        cap_stage_valid_r <= 1'b0;
      end
      if (cap_stage_move) begin
        cap_valid_r <= 1'b1;
      end else if (i_cap_ready) begin
        cap_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_leave) begin
      cap_job_r         <= job_r;
      cap_mb_r          <= mark_mb_r;
      cap_bytes_r       <= frame_bytes;
      cap_tail_r        <= mark_tail_r;
      cap_triple_bins_r <= (BINS_W + 2)'(mark_bins_r) + (BINS_W + 2)'({mark_bins_r, 1'b0});
      cap_nal_bytes_r   <= vcl_bytes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_stage_move) begin
      cap_r.job     <= cap_job_r;
      cap_r.mb_addr <= cap_mb_r;
      cap_r.bytes   <= cap_bytes_r;
      cap_r.tail    <= cap_tail_r;
      cap_r.excess  <= $signed(EXCESS_W'(cap_triple_bins_r) - EXCESS_W'({cap_nal_bytes_r, 5'b0}));
    end
  end

  assign o_cap_valid = cap_valid_r;
  assign o_cap       = cap_r;

  alr_nal_beat u_beat (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_ring_base    (i_ring_base),
      .i_ring_size    (i_ring_size),
      .i_restart      (i_ring_restart),
      .i_sync         (sync),
      .i_sync_offset  (o_ring_wrptr),
      .i_sync_position(committed),
      .i_valid        (ring_valid && !ring_skip && (!ring_bytes.mark || cap_free)),
      .o_ready        (beat_input_ready),
      .i_bytes        (ring_bytes),
      .o_beat_valid   (beat_push),
      .i_beat_ready   (beat_ready),
      .o_beat         (beat_in),
      .o_chunk_valid  (chunk_push),
      .i_chunk_ready  (chunk_ready),
      .o_chunk        (chunk_in),
      .o_frame_valid  (frame_push),
      .i_frame_ready  (frame_ready),
      .o_frame        (frame_in)
  );

  // unclaimed beats are dropped by an abort once every issued burst has its data
  assign beat_flush = i_flush && !claimed;

  alr_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(beat_flush),
      .i_valid(beat_push),
      .o_ready(beat_ready),
      .i_data (beat_in),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data (beat_head),
      .o_count(beat_count)
  );

  alr_fifo #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(CHUNK_FIFO_DEPTH)
  ) u_chunk_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(chunk_push),
      .o_ready(chunk_ready),
      .i_data (chunk_in),
      .o_valid(chunk_valid),
      .i_ready(chunk_pop),
      .o_data (chunk_head),
      .o_count(chunk_count)
  );

  alr_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_frame_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(frame_push),
      .o_ready(frame_ready),
      .i_data (frame_in),
      .o_valid(frame_valid),
      .i_ready(frame_pop),
      .o_data (frame_head),
      .o_count(frame_count)
  );

  alr_nal_axi #(
      .OUTSTANDING(WRITE_OUTSTANDING)
  ) u_axi (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_ring_size       (i_ring_size),
      .i_ring_rdptr      (i_ring_rdptr),
      .i_ring_rdptr_moved(i_ring_rdptr_moved),
      .i_restart         (i_ring_restart),
      .i_sync            (sync),
      .i_cap_reached     (i_cap_reached),
      .i_chunk_valid     (chunk_valid),
      .o_chunk_pop       (chunk_pop),
      .i_chunk           (chunk_head),
      .i_beat_valid      (beat_valid),
      .o_beat_pop        (beat_pop),
      .i_beat            (beat_head),
      .i_frame_valid     (frame_valid),
      .o_frame_pop       (frame_pop),
      .i_frame           (frame_head),
      .o_wrptr           (o_ring_wrptr),
      .o_committed       (committed),
      .o_claimed         (claimed),
      .o_drained         (drained),
      .o_busy            (axi_busy),
      .o_report_valid    (o_report_valid),
      .o_report          (o_report),
      .o_write_error     (o_write_error),
      .o_awvalid         (o_awvalid),
      .i_awready         (i_awready),
      .o_awid            (o_awid),
      .o_awaddr          (o_awaddr),
      .o_awlen           (o_awlen),
      .o_awsize          (o_awsize),
      .o_awburst         (o_awburst),
      .o_awcache         (o_awcache),
      .o_awprot          (o_awprot),
      .o_wvalid          (o_wvalid),
      .i_wready          (i_wready),
      .o_wdata           (o_wdata),
      .o_wstrb           (o_wstrb),
      .o_wlast           (o_wlast),
      .i_bvalid          (i_bvalid),
      .o_bready          (o_bready),
      .i_bid             (i_bid),
      .i_bresp           (i_bresp)
  );

  // the fill position restarts from the committed pointer once the abort has drained
  assign sync = i_flush && drained;

  assign o_idle = drained && (state_r == ST_IDLE) && header_idle && !ring_valid
      && (beat_count == '0) && (chunk_count == '0) && (frame_count == '0) && !o_report_valid
      && !o_write_error && !cap_stage_valid_r && !cap_valid_r;

  // a slice waiting for coder bytes or for ring space needs no clock
  assign pad_left = $signed(excess_r) > 0;
  assign o_busy = (i_out_valid && o_out_ready) || i_ring_restart || header_busy
      || ((state_r == ST_HEADER) && header_idle) || (state_r == ST_PAD_SUM)
      || (state_r == ST_PAD_EXCESS) || ((state_r == ST_PAD) && (escape_ready || !pad_left))
      || ((state_r == ST_END) && escape_ready) || (ring_valid && ring_ready) || cap_stage_move
      || (cap_valid_r && i_cap_ready) || axi_busy;

`ifndef SYNTHESIS
  a_item_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_out_valid && (state_r == ST_IDLE) |-> i_out_item.kind == OUT_SLICE_START)
  else $error("coder item of kind %0d outside a slice", i_out_item.kind);

  a_no_nested_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_out_valid && (state_r == ST_DATA) |-> i_out_item.kind != OUT_SLICE_START)
  else $error("slice start inside a slice");

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_out_valid && !o_out_ready |=> i_out_valid && $stable(
      i_out_item
  ))
  else $error("coder item changed while stalled");

  a_cap_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_cap_valid && !i_cap_ready |=> o_cap_valid && $stable(
      o_cap
  ))
  else $error("stream count changed while stalled");

  logic [MB_ADDR_W-1:0] next_mark_mb_r;

  always_ff @(posedge i_clk) begin
    if (header_start) begin
      next_mark_mb_r <= i_out_item.slice.first_mb;
    end else if (mark_take) begin
      next_mark_mb_r <= next_mark_mb_r + 1'b1;
    end
  end

  a_mark_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    mark_take |-> i_out_item.mb_addr == next_mark_mb_r)
  else $error("mark of macroblock %0d, expected %0d", i_out_item.mb_addr, next_mark_mb_r);

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_awvalid && !o_wvalid && !o_bready)
  else $error("axi valid or ready during reset");
`endif

endmodule
