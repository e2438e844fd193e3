module alr_nal_epb
  import alr_pkg::*;
  import alr_nal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic       i_valid,
    output logic       o_ready,
    input  nal_bytes_t i_bytes,

    output logic        o_valid,
    input  logic        i_ready,
    output ring_bytes_t o_bytes,

    output logic [31:0] o_vcl_bytes,
    output logic [31:0] o_frame_bytes
);

  logic        [31:0] vcl_bytes_r;
  logic        [31:0] frame_bytes_r;
  logic        [ 1:0] zeros_r;
  logic        [ 1:0] zeros_nxt;
  logic               out_valid_r;
  ring_bytes_t        out_r;
  ring_bytes_t        out_nxt;
  logic               take;

  assign o_ready = !out_valid_r || i_ready;
  assign take    = i_valid && o_ready;

  // 03 goes in front of any byte up to 03 that follows two zero bytes
  always_comb begin
    logic [1:0] zeros;
    logic [1:0] count;
    zeros               = zeros_r;
    count               = '0;
    out_nxt             = '0;
    out_nxt.frame_start = i_bytes.frame_start;
    out_nxt.frame_end   = i_bytes.frame_end;
    out_nxt.mark        = i_bytes.mark;
    out_nxt.job         = i_bytes.job;
    for (int index = 0; index < OUT_BYTES; index++) begin
      if (index < int'(i_bytes.count)) begin
        if (!i_bytes.raw && (zeros == 2'd2) && (i_bytes.data[index] <= 8'h03)) begin
          out_nxt.data[count] = 8'h03;
          count               = count + 1'b1;
          zeros               = '0;
        end
        out_nxt.data[count] = i_bytes.data[index];
        count               = count + 1'b1;
        if (i_bytes.raw || (i_bytes.data[index] != 8'h00)) begin
          zeros = '0;
        end else if (zeros != 2'd2) begin
          zeros = zeros + 1'b1;
        end
      end
    end
    out_nxt.count = count;
    zeros_nxt     = zeros;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      zeros_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      if (take) begin
        zeros_r <= zeros_nxt;
      end
      if (o_ready) begin
        out_valid_r <= i_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      out_r <= out_nxt;
    end
  end

  // bytes of the picture's slice nal units after escaping, for the bin limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      vcl_bytes_r <= '0;
    end else if (take && i_bytes.frame_start) begin
      vcl_bytes_r <= '0;
    end else if (take && i_bytes.vcl) begin
      vcl_bytes_r <= vcl_bytes_r + 32'(out_nxt.count);
    end
  end

  // every byte of the frame after escaping, for the byte cap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      frame_bytes_r <= '0;
    end else if (take && i_bytes.frame_start) begin
      frame_bytes_r <= 32'(out_nxt.count);
    end else if (take) begin
      frame_bytes_r <= frame_bytes_r + 32'(out_nxt.count);
    end
  end

  assign o_vcl_bytes   = vcl_bytes_r;
  assign o_frame_bytes = frame_bytes_r;

  assign o_valid       = out_valid_r;
  assign o_bytes       = out_r;

`ifndef SYNTHESIS
  // the cabac data ends in the byte holding the stop bit, so no 03 is owed at the end
  a_slice_ends_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take && i_bytes.slice_end |-> zeros_r == '0)
  else $error("slice data ends in a zero byte");

  a_end_marker_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && (i_bytes.slice_end || i_bytes.frame_end) |-> i_bytes.count == '0)
  else $error("end marker carries bytes");

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_valid && !i_ready |=> o_valid && $stable(
      o_bytes
  ))
  else $error("escaped bytes changed while stalled");
`endif

endmodule
