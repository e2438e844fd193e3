// Takes a slice of up to BINS bins in the reset cycle, forms the entries of the regular channel
// and the bypass stream, and offers them to the four-bin coder in groups of any size. The coder's
// output is followed as fv_cabac_watch describes.
module fv_cabac_slice_core
  import alr_pkg::*;
#(
    parameter int unsigned BINS     = 12,
    parameter int unsigned CONTEXTS = 8,
    parameter int unsigned SLOTS    = 16,
    parameter int unsigned INDEX_W  = 4
) (
    input logic i_clk,
    input logic i_first,

    input logic        [BINS-1:0][1:0] i_kind,
    input logic        [BINS-1:0]      i_bin,
    input logic        [BINS-1:0][2:0] i_ctx,
    input logic        [BINS-1:0]      i_mb_end,
    input logic        [     3:0]      i_length,
    input slice_info_t                 i_slice,
    input logic        [     7:0]      i_position,
    input logic        [     3:0]      i_mb_pick,

    input logic [REG_LANE_CNT_W-1:0] i_group,
    input logic [BYP_LANE_CNT_W-1:0] i_byp_group,

    // slice as taken
    output logic       [   BINS-1:0][1:0] o_kind,
    output logic       [   BINS-1:0]      o_bin,
    output logic       [   BINS-1:0][2:0] o_ctx,
    output logic       [   BINS-1:0]      o_mb_end,
    output logic       [        3:0]      o_length,
    output logic       [        7:0]      o_position,
    output logic       [        3:0]      o_mb_pick,
    output logic                          o_started,
    output logic       [        7:0]      o_cycle,
    output reg_entry_t [  SLOTS-1:0]      o_entries,
    output logic       [INDEX_W-1:0]      o_entry_total,
    output logic       [  SLOTS-1:0]      o_bypass,
    output logic       [INDEX_W-1:0]      o_bypass_total,

    // coder output
    output logic            o_seen,
    output logic            o_bit,
    output logic     [ 7:0] o_stream_bits,
    output logic            o_ended,
    output logic     [31:0] o_bins,
    output logic     [ 3:0] o_mbs,
    output logic            o_picked,
    output mb_bits_t        o_pick_bits,
    output logic            o_verdict_valid,
    output logic            o_verdict_pcm
);

  localparam logic [1:0] BIN_BYPASS = 2'd1;
  localparam logic [1:0] BIN_TERMINATE = 2'd2;

  logic        rst_n;
  logic        started_r;
  slice_info_t slice_r;

  assign rst_n     = !i_first;
  assign o_started = started_r;

  always_ff @(posedge i_clk) begin
    started_r <= !i_first;
    if (i_first) begin
      o_kind     <= i_kind;
      o_bin      <= i_bin;
      o_ctx      <= i_ctx;
      o_mb_end   <= i_mb_end;
      o_length   <= i_length;
      slice_r    <= i_slice;
      o_position <= i_position;
      o_mb_pick  <= i_mb_pick;
    end
  end

  // regular channel entries between the slice tokens, and the bypass stream
  always_comb begin
    o_entries          = '0;
    o_bypass           = '0;
    o_entries[0].kind  = REG_SLICE_START;
    o_entries[0].slice = slice_r;
    o_entry_total      = INDEX_W'(1);
    o_bypass_total     = '0;
    for (int index = 0; index < BINS; index++) begin
      if (index < 32'(o_length)) begin
        if (o_kind[index] == BIN_BYPASS) begin
          o_bypass[o_bypass_total] = o_bin[index];
          o_bypass_total = o_bypass_total + 1'b1;
          o_entries[o_entry_total-1'b1].bypass_count =
              o_entries[o_entry_total-1'b1].bypass_count + 1'b1;
        end else begin
          o_entries[o_entry_total].kind =
              (o_kind[index] == BIN_TERMINATE) ? REG_TERMINATE : REG_BIN;
          o_entries[o_entry_total].bin = o_bin[index];
          o_entries[o_entry_total].ctx = CTX_W'(o_ctx[index]);
          o_entries[o_entry_total].mb_end = o_mb_end[index];
          o_entries[o_entry_total].slice = slice_r;
          o_entry_total = o_entry_total + 1'b1;
        end
      end
    end
    o_entries[o_entry_total].kind  = REG_SLICE_END;
    o_entries[o_entry_total].slice = slice_r;
    o_entry_total                  = o_entry_total + 1'b1;
  end

  // four-bin coder
  logic                            reg_valid;
  logic                            reg_ready;
  logic       [REG_LANE_CNT_W-1:0] reg_count;
  reg_entry_t [     REG_LANES-1:0] reg_entries;
  logic                            byp_valid;
  logic                            byp_ready;
  logic       [BYP_LANE_CNT_W-1:0] byp_count;
  logic       [     BYP_LANES-1:0] byp_bins;
  logic                            out_valid;
  out_item_t                       out_item;
  logic                            bits_valid;
  mb_bits_t                        bits;
  logic                            idle;
  logic                            busy;
  logic                            run_long;

  fv_cabac_feed #(
      .SLOTS  (SLOTS),
      .INDEX_W(INDEX_W)
  ) u_feed (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_start       (started_r),
      .i_entries     (o_entries),
      .i_entry_total (o_entry_total),
      .i_bypass      (o_bypass),
      .i_bypass_total(o_bypass_total),
      .i_group       (i_group),
      .i_byp_group   (i_byp_group),
      .o_reg_valid   (reg_valid),
      .i_reg_ready   (reg_ready),
      .o_reg_count   (reg_count),
      .o_reg_entries (reg_entries),
      .o_byp_valid   (byp_valid),
      .i_byp_ready   (byp_ready),
      .o_byp_count   (byp_count),
      .o_byp_bins    (byp_bins)
  );

  alr_cabac #(
      .CONTEXTS       (CONTEXTS),
      .REG_FIFO_DEPTH (2),
      .BYP_FIFO_DEPTH (2),
      .DESC_FIFO_DEPTH(8),
      .HOLD_WORDS     (16)
  ) u_core (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .o_idle         (idle),
      .o_busy         (busy),
      .i_reg_valid    (reg_valid),
      .o_reg_ready    (reg_ready),
      .i_reg_count    (reg_count),
      .i_reg_entries  (reg_entries),
      .i_byp_valid    (byp_valid),
      .o_byp_ready    (byp_ready),
      .i_byp_count    (byp_count),
      .i_byp_bins     (byp_bins),
      .o_out_valid    (out_valid),
      .i_out_ready    (1'b1),
      .o_out_item     (out_item),
      .o_bits_valid   (bits_valid),
      .o_bits         (bits),
      .o_verdict_valid(o_verdict_valid),
      .o_verdict_pcm  (o_verdict_pcm),
      .o_run_long     (run_long)
  );

  fv_cabac_watch u_watch (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_position   (o_position),
      .i_mb_pick    (o_mb_pick),
      .i_out_valid  (out_valid),
      .i_out_ready  (1'b1),
      .i_out_item   (out_item),
      .i_bits_valid (bits_valid),
      .i_bits       (bits),
      .o_seen       (o_seen),
      .o_bit        (o_bit),
      .o_stream_bits(o_stream_bits),
      .o_ended      (o_ended),
      .o_bins       (o_bins),
      .o_mbs        (o_mbs),
      .o_picked     (o_picked),
      .o_pick_bits  (o_pick_bits)
  );

  // cycles since the reset, so that every slice is seen to its end within the depth
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      o_cycle <= '0;
    end else if (o_cycle != '1) begin
      o_cycle <= o_cycle + 1'b1;
    end
  end

endmodule
