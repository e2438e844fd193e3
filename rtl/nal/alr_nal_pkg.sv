package alr_nal_pkg;

  import alr_pkg::*;

  localparam int unsigned FIELD_W = 2 * MB_ADDR_W - 1;
  localparam int unsigned FIELD_LENGTH_W = 6;
  localparam int unsigned BEAT_BYTES = WR_DATA_W / 8;
  localparam int unsigned BEAT_LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_BYTES = BURST_BEATS_MAX * BEAT_BYTES;
  localparam int unsigned CHUNK_BEATS_W = $clog2(BURST_BEATS_MAX + 1);
  localparam int unsigned CHUNK_BYTES_W = $clog2(BURST_BYTES + 1);
  localparam int unsigned EP_BYTES = 3;
  localparam logic [7:0] NAL_SPS = 8'h67;
  localparam logic [7:0] NAL_PPS = 8'h68;
  localparam logic [7:0] NAL_IDR = 8'h65;

  // bytes on their way to emulation prevention
  typedef struct packed {
    logic [1:0]                count;
    logic [OUT_BYTES-1:0][7:0] data;
    logic                      raw;
    logic                      frame_start;
    logic                      frame_end;
    logic                      slice_end;
    logic                      mark;
    logic                      vcl;
    logic [JOB_W-1:0]          job;
  } nal_bytes_t;

  // escaped bytes on their way to the ring
  typedef struct packed {
    logic [1:0]               count;
    logic [EP_BYTES-1:0][7:0] data;
    logic                     frame_start;
    logic                     frame_end;
    logic                     mark;
    logic [JOB_W-1:0]         job;
  } ring_bytes_t;

  typedef struct packed {
    logic [WR_DATA_W-1:0]  data;
    logic [BEAT_BYTES-1:0] strb;
  } beat_t;

  // beats that form one burst, never across 128 bytes, the ring end or a frame end
  typedef struct packed {
    logic [ADDR_W-1:0]        addr;
    logic [CHUNK_BEATS_W-1:0] beats;
    logic [CHUNK_BYTES_W-1:0] bytes;
    logic [31:0]              end_offset;
  } chunk_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [31:0]      start_offset;
    logic [31:0]      bytes;
    logic [31:0]      end_position;
  } frame_t;

endpackage
