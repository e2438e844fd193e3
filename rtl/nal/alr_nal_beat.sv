module alr_nal_beat
  import alr_pkg::*;
  import alr_nal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic [ADDR_W-1:0] i_ring_base,
    input logic [      31:0] i_ring_size,
    input logic              i_restart,
    input logic              i_sync,
    input logic [      31:0] i_sync_offset,
    input logic [      31:0] i_sync_position,

    input  logic        i_valid,
    output logic        o_ready,
    input  ring_bytes_t i_bytes,

    output logic  o_beat_valid,
    input  logic  i_beat_ready,
    output beat_t o_beat,

    output logic   o_chunk_valid,
    input  logic   i_chunk_ready,
    output chunk_t o_chunk,

    output logic   o_frame_valid,
    input  logic   i_frame_ready,
    output frame_t o_frame
);

  localparam logic [31:0] BEAT_MASK = ~32'(BEAT_BYTES - 1);

  // fill position
  logic [             31:0] beat_offset_r;
  logic [       ADDR_W-1:0] beat_addr_r;
  logic [             31:0] beat_to_end_r;
  logic [  BEAT_LANE_W-1:0] lane_r;
  logic [    WR_DATA_W-1:0] beat_data_r;
  logic [   BEAT_BYTES-1:0] beat_strb_r;
  logic [             31:0] position_r;

  // open chunk and frame
  logic [CHUNK_BEATS_W-1:0] chunk_beats_r;
  logic [CHUNK_BYTES_W-1:0] chunk_bytes_r;
  logic [       ADDR_W-1:0] chunk_addr_r;
  logic [        JOB_W-1:0] frame_job_r;
  logic [             31:0] frame_start_r;
  logic [             31:0] frame_bytes_r;

  logic                     take;
  logic [              2:0] count;
  logic [    BEAT_LANE_W:0] lane_end;
  logic                     beat_full;
  logic                     frame_end;
  logic                     last_in_ring;
  logic                     chunk_close;
  logic [              2:0] first_count;
  logic [    WR_DATA_W-1:0] filled_data;
  logic [   BEAT_BYTES-1:0] filled_strb;
  logic [    WR_DATA_W-1:0] spill_data;
  logic [   BEAT_BYTES-1:0] spill_strb;
  logic [       ADDR_W-1:0] chunk_addr;
  logic [             31:0] next_offset;
  logic [             31:0] fill_offset;

  // The abort stops the take and not the ready, so that no path runs from i_flush through the
  // escaper and the header generator to o_busy. Every stage ahead of this one clears on i_flush.
  assign o_ready      = i_beat_ready && i_chunk_ready && i_frame_ready;
  assign take         = i_valid && o_ready && !i_flush;
  assign count        = 3'(i_bytes.count);
  assign frame_end    = i_bytes.frame_end;
  assign lane_end     = {1'b0, lane_r} + (BEAT_LANE_W + 1)'(count);
  assign beat_full    = lane_end[BEAT_LANE_W];
  assign first_count  = beat_full ? 3'(BEAT_BYTES - 32'(lane_r)) : count;
  assign last_in_ring = beat_to_end_r == 32'(BEAT_BYTES);
  assign chunk_close  = (beat_addr_r[6:3] == 4'hf) || last_in_ring;
  assign chunk_addr   = (chunk_beats_r == '0) ? beat_addr_r : chunk_addr_r;
  assign next_offset  = last_in_ring ? '0 : beat_offset_r + 32'(BEAT_BYTES);
  assign fill_offset  = beat_offset_r | 32'(lane_r);

  // bytes into their lanes, the ones past lane 7 start the next beat
  always_comb begin
    filled_data = beat_data_r;
    filled_strb = beat_strb_r;
    spill_data  = '0;
    spill_strb  = '0;
    for (int index = 0; index < EP_BYTES; index++) begin
      if (index < int'(count)) begin
        if (int'(lane_r) + index < BEAT_BYTES) begin
          filled_data[8*(int'(lane_r)+index)+:8] = i_bytes.data[index];
          filled_strb[int'(lane_r)+index]        = 1'b1;
        end else begin
          spill_data[8*(int'(lane_r)+index-BEAT_BYTES)+:8] = i_bytes.data[index];
          spill_strb[int'(lane_r)+index-BEAT_BYTES]        = 1'b1;
        end
      end
    end
  end

  // beat, chunk and frame records
  always_comb begin
    o_beat_valid         = 1'b0;
    o_beat.data          = filled_data;
    o_beat.strb          = filled_strb;
    o_chunk_valid        = 1'b0;
    o_chunk.addr         = chunk_addr;
    o_chunk.beats        = chunk_beats_r + 1'b1;
    o_chunk.bytes        = chunk_bytes_r + CHUNK_BYTES_W'(first_count);
    o_chunk.end_offset   = next_offset;
    o_frame_valid        = take && frame_end;
    o_frame.job          = frame_job_r;
    o_frame.start_offset = frame_start_r;
    o_frame.bytes        = frame_bytes_r;
    o_frame.end_position = position_r;
    if (take) begin
      if (frame_end) begin
        // a partial beat is written now and rewritten by the next frame
        o_beat_valid  = beat_strb_r != '0;
        o_chunk_valid = (beat_strb_r != '0) || (chunk_beats_r != '0);
        if (beat_strb_r == '0) begin
          o_chunk.beats      = chunk_beats_r;
          o_chunk.end_offset = beat_offset_r;
        end else begin
          o_chunk.end_offset = fill_offset;
        end
      end else if (beat_full) begin
        o_beat_valid  = 1'b1;
        o_chunk_valid = chunk_close;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      beat_offset_r <= '0;
      beat_addr_r   <= i_ring_base;
      beat_to_end_r <= i_ring_size;
      lane_r        <= '0;
      beat_strb_r   <= '0;
      position_r    <= '0;
      chunk_beats_r <= '0;
      chunk_bytes_r <= '0;
    end else if (i_sync) begin
      beat_offset_r <= i_sync_offset & BEAT_MASK;
      beat_addr_r   <= i_ring_base + (i_sync_offset & BEAT_MASK);
      beat_to_end_r <= i_ring_size - (i_sync_offset & BEAT_MASK);
      lane_r        <= i_sync_offset[BEAT_LANE_W-1:0];
      beat_strb_r   <= '0;
      position_r    <= i_sync_position;
      chunk_beats_r <= '0;
      chunk_bytes_r <= '0;
    end else if (i_flush) begin
      beat_strb_r   <= '0;
      chunk_beats_r <= '0;
      chunk_bytes_r <= '0;
    end else if (take) begin
      position_r <= position_r + 32'(count);
      if (frame_end) begin
        beat_strb_r   <= '0;
        chunk_beats_r <= '0;
        chunk_bytes_r <= '0;
      end else if (beat_full) begin
        beat_offset_r <= next_offset;
        beat_addr_r <= last_in_ring ? i_ring_base : beat_addr_r + ADDR_W'(BEAT_BYTES);
        beat_to_end_r <= last_in_ring ? i_ring_size : beat_to_end_r - 32'(BEAT_BYTES);
        lane_r <= lane_end[BEAT_LANE_W-1:0];
        beat_strb_r <= spill_strb;
        chunk_beats_r <= chunk_close ? '0 : chunk_beats_r + 1'b1;
        chunk_bytes_r <= chunk_close ? CHUNK_BYTES_W'(count - first_count)
                                     : chunk_bytes_r + CHUNK_BYTES_W'(count);
      end else begin
        lane_r        <= lane_end[BEAT_LANE_W-1:0];
        beat_strb_r   <= filled_strb;
        chunk_bytes_r <= chunk_bytes_r + CHUNK_BYTES_W'(count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !frame_end) begin
      beat_data_r <= beat_full ? spill_data : filled_data;
      if (chunk_beats_r == '0) begin
        chunk_addr_r <= beat_addr_r;
      end
    end
  end

  // frame bookkeeping for the report
  always_ff @(posedge i_clk) begin
    if (take && i_bytes.frame_start) begin
      frame_job_r   <= i_bytes.job;
      frame_start_r <= fill_offset;
      frame_bytes_r <= 32'(count);
    end else if (take) begin
      frame_bytes_r <= frame_bytes_r + 32'(count);
    end
  end

  // macroblock marks are counted before the beats
  logic unused_mark;
  assign unused_mark = i_bytes.mark;

`ifndef SYNTHESIS
  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && i_bytes.frame_end |-> (count == '0) && !i_bytes.frame_start)
  else $error("frame end marker with bytes");

  a_chunk_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(chunk_beats_r) < BURST_BEATS_MAX)
  else $error("open chunk of %0d beats", chunk_beats_r);

  a_chunk_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_chunk_valid |-> (o_chunk.bytes != '0) && (32'(o_chunk.bytes) <= 32'(o_chunk.beats) * BEAT_BYTES))
  else $error("chunk of %0d bytes in %0d beats", o_chunk.bytes, o_chunk.beats);

  a_ring_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ring_base[5:0] == '0) && (i_ring_size[5:0] == '0))
  else $error("ring base or size not a multiple of 64");

  a_inside_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart || i_sync || i_flush)
    (beat_offset_r < i_ring_size) && (beat_to_end_r == i_ring_size - beat_offset_r)
    && (beat_addr_r == i_ring_base + beat_offset_r))
  else $error("fill position outside the ring");
`endif

endmodule
