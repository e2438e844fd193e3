// Stand-in for the low update in the join proof, read in place of the RTL file of the same
// module. It keeps the two stages of valid flags and the count in flight, and its chunk holds
// the bins of the segment in bin order, one bit each: the LPS flag of every regular or terminate
// bin and the value of every bypass bin, the oldest bit on top.
module alr_cabac_low
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic             i_restore,
    input logic [LOW_W-1:0] i_restore_low,

    input logic     i_seg_valid,
    input segment_t i_seg,

    output logic                    o_chunk_valid,
    output logic      [CHUNK_W-1:0] o_chunk,
    output seg_info_t               o_info,
    output pcm_info_t               o_pcm,
    output logic      [  LOW_W-1:0] o_low,

    output logic [2:0] o_in_flight
);

  localparam int unsigned STAGES = 2;
  localparam int unsigned BITS = SEG_SLOTS + SEG_BYPASS;

  logic      [ STAGES-1:0]           valid_r;
  logic      [ STAGES-1:0][BITS-1:0] chunk_r;
  seg_info_t [ STAGES-1:0]           info_r;

  logic      [   BITS-1:0]           chunk;
  logic      [SHIFT_W-1:0]           length;
  logic                              drop;

  // bins of the segment in order
  always_comb begin
    chunk  = BITS'(i_seg.run_bins[0]);
    length = SHIFT_W'(i_seg.run_length[0]);
    for (int lane = 0; lane < SEG_SLOTS; lane++) begin
      if (i_seg.slot_valid[lane]) begin
        chunk  = {chunk[BITS-2:0], i_seg.lps[lane]};
        length = length + 1'b1;
      end
      chunk  = (chunk << i_seg.run_length[lane+1]) | BITS'(i_seg.run_bins[lane+1]);
      length = length + SHIFT_W'(i_seg.run_length[lane+1]);
    end
  end

  assign drop = i_flush || i_restore;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_seg_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    chunk_r[0] <= chunk;
    info_r[0] <= '{
        kind: i_seg.kind,
        shift: (i_seg.kind == SEG_BINS) ? length : '0,
        mb_end: i_seg.mb_end,
        stop: i_seg.stop,
        bin_total: i_seg.bin_total,
        slice: i_seg.slice
    };
    for (int stage = 1; stage < STAGES; stage++) begin
      chunk_r[stage] <= chunk_r[stage-1];
      info_r[stage]  <= info_r[stage-1];
    end
  end

  assign o_chunk_valid = valid_r[STAGES-1];
  assign o_chunk       = CHUNK_W'(chunk_r[STAGES-1]);
  assign o_info        = info_r[STAGES-1];
  assign o_pcm         = '0;
  assign o_low         = '0;
  assign o_in_flight   = 3'($countones(valid_r));

`ifndef JOIN_INPUTS_PROVED
  // the segment rules that the proofs of the low update assume, as far as they are not values
  // of stage 2
  always_comb begin
    int unsigned bypass_total;
    int unsigned flushes;
    if (i_rst_n && !drop && i_seg_valid) begin
      bypass_total = 0;
      flushes      = 0;
      assert (i_seg.kind inside {SEG_BINS, SEG_START, SEG_END});
      for (int run = 0; run < SEG_RUNS; run++) begin
        bypass_total = bypass_total + 32'(i_seg.run_length[run]);
        assert (32'(i_seg.run_length[run]) <= SEG_BYPASS);
        assert ((i_seg.run_bins[run] >> i_seg.run_length[run]) == '0);
      end
      assert (bypass_total <= SEG_BYPASS);
      for (int lane = 0; lane < SEG_SLOTS; lane++) begin
        flushes = flushes + 32'(i_seg.flush[lane]);
        if (!i_seg.slot_valid[lane]) begin
          assert ((i_seg.run_length[lane+1] == '0) && !i_seg.flush[lane]);
        end else if (i_seg.flush[lane]) begin
          assert (i_seg.lps[lane]);
        end
      end
      assert (flushes <= 1);
      assert (i_seg.stop == (flushes != 0));
      if (i_seg.kind != SEG_BINS) begin
        assert ((i_seg.slot_valid == '0) && (bypass_total == 0));
      end else begin
        assert (32'(i_seg.bin_total) == 32'(length));
      end
    end
  end
`endif

endmodule
