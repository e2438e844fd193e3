// Drives alr_cabac_emit with one slice for the emit harnesses: the start token, the chunks up to
// the one with the stop bit, and the end token. It also follows one bit of the descriptors,
// which leave out the first bit of the slice, so descriptor bit k is bit k + 1 of the stream.
module fv_cabac_emit_drive
  import alr_pkg::*;
  import alr_cabac_pkg::*;
  import fv_cabac_std_pkg::*;
#(
    parameter int unsigned COUNT_W = STD_COUNT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_valid,
    input logic        [   CHUNK_W-1:0] i_chunk,
    input logic        [   SHIFT_W-1:0] i_shift,
    input logic                         i_stop,
    input logic                         i_mb_end,
    input logic        [     LOW_W-1:0] i_low,
    input logic        [SEG_BINS_W-1:0] i_bin_total,
    input slice_info_t                  i_slice,
    input logic        [   COUNT_W-1:0] i_position,

    output feed_e               o_feed,
    output logic                o_coded,
    output logic                o_desc_valid,
    output desc_t               o_desc,
    output logic  [COUNT_W-1:0] o_given_before,
    output logic  [COUNT_W-1:0] o_given,
    output logic                o_known_before,
    output logic                o_known,
    output logic                o_value
);

  feed_e     feed_r;
  logic      chunk_valid;
  logic      coded;
  seg_info_t info;

  assign chunk_valid = (feed_r == FEED_START) || (feed_r == FEED_END)
      || ((feed_r == FEED_BINS) && i_valid);
  assign coded = (feed_r == FEED_BINS) && i_valid;

  always_comb begin
    info           = '0;
    info.shift     = i_shift;
    info.stop      = i_stop;
    info.mb_end    = i_mb_end;
    info.bin_total = i_bin_total;
    info.slice     = i_slice;
    unique case (feed_r)
      FEED_START: info.kind = SEG_START;
      FEED_END:   info.kind = SEG_END;
      default:    info.kind = SEG_BINS;
    endcase
    if (feed_r != FEED_BINS) begin
      info.shift     = '0;
      info.stop      = 1'b0;
      info.mb_end    = 1'b0;
      info.bin_total = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_r <= FEED_START;
    end else if (chunk_valid) begin
      unique case (feed_r)
        FEED_START: feed_r <= FEED_BINS;
        FEED_BINS:  feed_r <= i_stop ? FEED_END : FEED_BINS;
        default:    feed_r <= FEED_DONE;
      endcase
    end
  end

  logic                 desc_valid;
  logic                 desc_pending;
  desc_t                desc;
  logic                 bits_valid;
  mb_bits_t             bits;
  logic                 verdict_valid;
  logic                 verdict_pcm;
  logic                 verdict_due;
  logic                 restore;
  logic     [LOW_W-1:0] restore_low;
  logic                 run_long;

  alr_cabac_emit u_emit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (1'b0),
      .i_chunk_valid  (chunk_valid),
      .i_chunk        (coded ? i_chunk : '0),
      .i_info         (info),
      .i_pcm          ('0),
      .i_low          (i_low),
      .o_desc_valid   (desc_valid),
      .o_desc_pending (desc_pending),
      .o_desc         (desc),
      .o_bits_valid   (bits_valid),
      .o_bits         (bits),
      .o_verdict_valid(verdict_valid),
      .o_verdict_pcm  (verdict_pcm),
      .o_verdict_due  (verdict_due),
      .o_restore      (restore),
      .o_restore_low  (restore_low),
      .o_run_long     (run_long)
  );

  // followed bit, taken from the descriptor that holds it
  logic [COUNT_W-1:0] place;
  logic [COUNT_W-1:0] given_r;
  logic [COUNT_W-1:0] given;
  logic [COUNT_W-1:0] desc_length;
  logic [COUNT_W-1:0] offset;
  logic               desc_bit;
  logic               holds;
  logic               known_r;
  logic               value_r;
  logic               known;
  logic               value;

  function automatic logic bit_of(desc_t bits, logic [COUNT_W-1:0] index);
    if (bits.lead_valid && (index == '0)) begin
      return bits.lead_bit;
    end else if (index < COUNT_W'(bits.lead_valid) + COUNT_W'(bits.run_length)) begin
      return !bits.lead_bit;
    end
    return bits.tail[TAIL_W-1-32'(index-COUNT_W'(bits.lead_valid)-COUNT_W'(bits.run_length))];
  endfunction

  assign place = i_position - 1'b1;

  always_comb begin
    desc_length = '0;
    if (desc_valid && (desc.kind == DESC_BITS)) begin
      desc_length = COUNT_W'(desc.lead_valid) + COUNT_W'(desc.run_length)
          + COUNT_W'(desc.tail_length);
    end
    given    = given_r + desc_length;
    offset   = place - given_r;
    desc_bit = bit_of(desc, offset);
    holds    = (place >= given_r) && (place < given);
    known    = known_r || holds;
    value    = known_r ? value_r : desc_bit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      given_r <= '0;
      known_r <= 1'b0;
      value_r <= 1'b0;
    end else begin
      given_r <= given;
      known_r <= known;
      value_r <= value;
    end
  end

  assign o_feed         = feed_r;
  assign o_coded        = coded;
  assign o_desc_valid   = desc_valid;
  assign o_desc         = desc;
  assign o_given_before = given_r;
  assign o_given        = given;
  assign o_known_before = known_r;
  assign o_known        = known;
  assign o_value        = value;

endmodule
