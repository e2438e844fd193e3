// low register, outstanding count and PutBit of clause 9.3.4.2 of the standard, with the first
// bit of the slice counted as written and one stream bit followed, beside the stream as a binary
// number and the bin-serial update of one bin
package fv_cabac_std_pkg;

  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;

  localparam int unsigned STD_COUNT_W = 12;
  localparam int unsigned STD_LOW_W = 10;

  typedef struct packed {
    logic [STD_LOW_W-1:0]   low;
    logic [STD_COUNT_W-1:0] outstanding;
    logic [STD_COUNT_W-1:0] written;
    logic                   known;
    logic                   value;
  } standard_t;

  function automatic standard_t put(standard_t state, logic bin, logic [STD_COUNT_W-1:0] place);
    standard_t after;
    after = state;
    if ((place >= state.written) && (place <= state.written + state.outstanding)) begin
      after.known = 1'b1;
      after.value = (place == state.written) ? bin : !bin;
    end
    after.written     = state.written + state.outstanding + 1'b1;
    after.outstanding = '0;
    return after;
  endfunction

  // one step of RenormE
  function automatic standard_t renorm(standard_t state, logic [STD_COUNT_W-1:0] place);
    standard_t after;
    after = state;
    if (state.low < STD_LOW_W'(256)) begin
      after = put(state, 1'b0, place);
    end else if (state.low >= STD_LOW_W'(512)) begin
      after     = put(state, 1'b1, place);
      after.low = state.low - STD_LOW_W'(512);
    end else begin
      after.outstanding = state.outstanding + 1'b1;
      after.low         = state.low - STD_LOW_W'(256);
    end
    after.low = after.low << 1;
    return after;
  endfunction

  // EncodeBypass
  function automatic standard_t encode_bypass(standard_t state, logic bin, logic [8:0] range,
                                              logic [STD_COUNT_W-1:0] place);
    standard_t               after;
    logic      [STD_LOW_W:0] low;
    after = state;
    low   = {state.low, 1'b0} + (bin ? (STD_LOW_W + 1)'(range) : '0);
    if (low >= (STD_LOW_W + 1)'(1024)) begin
      after     = put(state, 1'b1, place);
      after.low = STD_LOW_W'(low - (STD_LOW_W + 1)'(1024));
    end else if (low < (STD_LOW_W + 1)'(512)) begin
      after     = put(state, 1'b0, place);
      after.low = STD_LOW_W'(low);
    end else begin
      after.outstanding = state.outstanding + 1'b1;
      after.low         = STD_LOW_W'(low - (STD_LOW_W + 1)'(512));
    end
    return after;
  endfunction

  // EncodeFlush after the renormalization of a terminate bin of value 1: PutBit of bit 9, then
  // bit 8 and the stop bit written as they are
  function automatic standard_t encode_flush(standard_t state, logic [STD_COUNT_W-1:0] place);
    standard_t after;
    after = put(state, state.low[9], place);
    if (place == after.written) begin
      after.known = 1'b1;
      after.value = state.low[8];
    end
    if (place == after.written + 1'b1) begin
      after.known = 1'b1;
      after.value = 1'b1;
    end
    after.written = after.written + STD_COUNT_W'(2);
    after.low     = '0;
    return after;
  endfunction

  // the stream as a binary number: its length, the bits before the head that are final, and the
  // followed bit
  typedef struct packed {
    logic [STD_COUNT_W-1:0] length;
    logic [STD_COUNT_W-1:0] final_place;
    logic                   head_valid;
    logic                   value;
  } stream_t;

  function automatic stream_t extend(stream_t state, logic [CHUNK_W-1:0] chunk,
                                     logic [SHIFT_W-1:0] shift, logic stop,
                                     logic [STD_COUNT_W-1:0] place);
    stream_t                   after;
    logic    [    CHUNK_W-1:0] zeros;
    logic    [STD_COUNT_W-1:0] newest_zero;
    logic    [    SHIFT_W-1:0] arrival;
    after        = state;
    after.length = state.length + STD_COUNT_W'(shift);
    zeros        = ~chunk & ~({CHUNK_W{1'b1}} << shift);
    newest_zero  = '0;
    for (int index = CHUNK_W - 1; index >= 0; index--) begin
      if (zeros[index]) begin
        newest_zero = STD_COUNT_W'(index);
      end
    end

    // the head becomes a 1 and the ones after it 0s, of which the newest is the new head
    if (chunk[shift]) begin
      if ((place >= state.final_place) && (place < state.length)) begin
        after.value = place == state.final_place;
      end
      if (state.length - state.final_place > STD_COUNT_W'(1)) begin
        after.final_place = state.length - 1'b1;
      end else begin
        after.final_place = state.length;
        after.head_valid  = 1'b0;
      end
    end

    // chunk bit k lands at place length + shift - 1 - k, and its newest 0 is the new head
    arrival = SHIFT_W'(after.length - 1'b1 - place);
    if ((place >= state.length) && (place < after.length)) begin
      after.value = chunk[arrival];
    end
    if (zeros != '0) begin
      after.final_place = after.length - 1'b1 - newest_zero;
      after.head_valid  = 1'b1;
    end

    // the stop bit, after which every bit is final
    if (stop) begin
      if (place == after.length) begin
        after.value = 1'b1;
      end
      after.length      = after.length + 1'b1;
      after.final_place = after.length;
      after.head_valid  = 1'b0;
    end
    return after;
  endfunction

  // one slice as the emit harnesses feed it
  typedef enum logic [1:0] {
    FEED_START = 2'd0,
    FEED_BINS  = 2'd1,
    FEED_END   = 2'd2,
    FEED_DONE  = 2'd3
  } feed_e;

  // bin kinds of the harnesses
  localparam logic [1:0] STD_REGULAR = 2'd0;
  localparam logic [1:0] STD_BYPASS = 2'd1;
  localparam logic [1:0] STD_TERMINATE = 2'd2;

  // low shifted out to the left by the bins so far, with the range after them
  typedef struct packed {
    logic [WIDE_W-1:0]   wide;
    logic [IRANGE_W-1:0] range;
    logic [SHIFT_W-1:0]  shift;
    logic                stop;
    logic                legal;
  } serial_bin_t;

  // one bin of the bin-serial update, with the flush of a terminate bin of value 1
  function automatic serial_bin_t code_bin(logic [WIDE_W-1:0] wide, logic [IRANGE_W-1:0] range,
                                           logic [1:0] kind, logic bin, logic lps,
                                           logic [7:0] range_lps);
    serial_bin_t                result;
    logic        [IRANGE_W-1:0] range_mps;
    logic        [IRANGE_W-1:0] addend;
    logic        [         7:0] lps_range;
    logic        [RENORM_W-1:0] bin_shift;
    logic                       terminate;
    result.legal = 1'b1;
    result.stop  = 1'b0;
    if (kind == STD_BYPASS) begin
      result.wide  = (wide << 1) + (bin ? WIDE_W'(range) : '0);
      result.range = range;
      result.shift = SHIFT_W'(1);
    end else begin
      terminate = kind == STD_TERMINATE;
      lps_range = terminate ? 8'd2 : range_lps;
      range_mps = range - IRANGE_W'(lps_range);
      if (!terminate && ((range_lps < 8'd4) || (range_mps < IRANGE_W'(128)))) begin
        result.legal = 1'b0;
      end
      if (terminate ? bin : lps) begin
        addend    = range_mps;
        bin_shift = '0;
        for (int step = 0; step < 7; step++) begin
          if ((IRANGE_W'(lps_range) << bin_shift) < IRANGE_W'(256)) begin
            bin_shift = bin_shift + 1'b1;
          end
        end
        result.range = IRANGE_W'(lps_range) << bin_shift;
      end else begin
        addend       = '0;
        bin_shift    = RENORM_W'(range_mps < IRANGE_W'(256));
        result.range = range_mps << bin_shift;
      end
      result.wide  = (wide + WIDE_W'(addend)) << bin_shift;
      result.shift = SHIFT_W'(bin_shift);
      if (terminate && bin) begin
        result.wide  = result.wide << FLUSH_SHIFT;
        result.shift = result.shift + SHIFT_W'(FLUSH_SHIFT);
        result.stop  = 1'b1;
      end
    end
    return result;
  endfunction

endpackage
