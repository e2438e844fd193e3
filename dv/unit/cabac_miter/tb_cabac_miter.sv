// Runs the coder miter on random slices with the design's own range coder, low update and
// context initialization, and a random SliceQP. Its properties run as concurrent assertions.
module tb_cabac_miter;
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;

  localparam int unsigned BINS = 12;
  localparam int unsigned DEADLINE = 160;

  logic                                  clk = 1'b0;
  logic        [          BINS-1:0][1:0] kind;
  logic        [          BINS-1:0]      bin;
  logic        [          BINS-1:0][2:0] ctx;
  logic        [          BINS-1:0]      mb_end;
  logic        [               3:0]      length;
  slice_info_t                           slice;
  logic        [               7:0]      position;
  logic        [               3:0]      mb_pick;
  logic        [REG_LANE_CNT_W-1:0]      core_group;
  logic        [BYP_LANE_CNT_W-1:0]      core_byp_group;
  logic        [REG_LANE_CNT_W-1:0]      ref_group;
  logic        [BYP_LANE_CNT_W-1:0]      ref_byp_group;
  int                                    slices;
  int                                    longest;
  int                                    longest_core;
  longint                                bits;
  longint                                seen;

  fv_cabac_miter #(
      .BINS     (BINS),
      .CONTEXTS (8),
      .DEADLINE (DEADLINE),
      .FREE_INIT(1'b0)
  ) u_miter (
      .i_clk           (clk),
      .i_kind          (kind),
      .i_bin           (bin),
      .i_ctx           (ctx),
      .i_mb_end        (mb_end),
      .i_length        (length),
      .i_slice         (slice),
      .i_position      (position),
      .i_mb_pick       (mb_pick),
      .i_core_group    (core_group),
      .i_core_byp_group(core_byp_group),
      .i_ref_group     (ref_group),
      .i_ref_byp_group (ref_byp_group)
  );

  // the same slices against the standard's arithmetic written into the harness
  fv_cabac_join #(
      .BINS    (BINS),
      .CONTEXTS(8),
      .DEADLINE(DEADLINE)
  ) u_join (
      .i_clk           (clk),
      .i_kind          (kind),
      .i_bin           (bin),
      .i_ctx           (ctx),
      .i_mb_end        (mb_end),
      .i_length        (length),
      .i_slice         (slice),
      .i_position      (position),
      .i_mb_pick       (mb_pick),
      .i_core_group    (core_group),
      .i_core_byp_group(core_byp_group)
  );

  // the emit stage against the standard on random segments, one slice after another
  localparam int unsigned SEG_BINS = 12;

  logic                     std_rst_n;
  logic                     std_want;
  logic [         3:0]      std_count;
  logic [SEG_BINS-1:0][1:0] std_kind;
  logic [SEG_BINS-1:0]      std_bin;
  logic [SEG_BINS-1:0]      std_lps;
  logic [SEG_BINS-1:0][7:0] std_range_lps;
  logic                     std_mb_end;
  logic [        11:0]      std_position;
  int                       std_slices;
  logic [        31:0]      std_seed;

  // a generator of its own, so that the slices of the miters do not change with it
  function automatic int unsigned std_draw(int unsigned low, int unsigned high);
    std_seed = std_seed ^ (std_seed << 13);
    std_seed = std_seed ^ (std_seed >> 17);
    std_seed = std_seed ^ (std_seed << 5);
    return low + (std_seed % (high - low + 1));
  endfunction

  fv_cabac_emit_std u_emit_std (
      .i_clk      (clk),
      .i_rst_n    (std_rst_n),
      .i_valid    (std_want && u_emit_std.legal),
      .i_count    (std_count),
      .i_kind     (std_kind),
      .i_bin      (std_bin),
      .i_lps      (std_lps),
      .i_range_lps(std_range_lps),
      .i_mb_end   (std_mb_end),
      .i_slice    (slice),
      .i_position (std_position)
  );

  // the emit stage against the stream as a number, on the same chunks
  fv_cabac_emit_stream u_emit_stream (
      .i_clk      (clk),
      .i_rst_n    (std_rst_n),
      .i_valid    (std_want && u_emit_std.legal),
      .i_chunk    (u_emit_std.wide[LOW_W+:CHUNK_W]),
      .i_shift    (u_emit_std.shift),
      .i_stop     (u_emit_std.stop),
      .i_mb_end   (std_mb_end),
      .i_low      (u_emit_std.wide[LOW_W-1:0]),
      .i_bin_total(SEG_BINS_W'(std_count)),
      .i_slice    (slice),
      .i_position (std_position)
  );

  // up to four regular or terminate bins and up to eight bypass bins, and the terminate bin of
  // value 1 last, once the slice is long enough
  task automatic draw_segment();
    int   regular;
    int   bypass;
    logic last;
    regular   = 0;
    bypass    = 0;
    last      = (std_draw(0, 60) == 0) || (u_emit_std.events_r > 12'd3000);
    std_want  = std_draw(0, 3) != 0;
    std_count = 4'(std_draw(1, SEG_BINS));
    for (int index = 0; index < SEG_BINS; index++) begin
      std_kind[index]      = 2'(std_draw(0, 2));
      std_bin[index]       = 1'(std_draw(0, 1));
      std_lps[index]       = std_draw(0, 3) == 0;
      std_range_lps[index] = 8'(std_draw(4, 240));
      if ((std_kind[index] == 2'd1) ? (bypass == 8) : (regular == 4)) begin
        std_kind[index] = (std_kind[index] == 2'd1) ? 2'd0 : 2'd1;
      end
      if ((std_kind[index] == 2'd1) ? (bypass == 8) : (regular == 4)) begin
        std_count = 4'(index);
        break;
      end
      if (std_kind[index] == 2'd1) begin
        bypass++;
      end else begin
        regular++;
      end
      if (std_kind[index] == 2'd2) begin
        std_bin[index] = last && (index + 1 == 32'(std_count));
      end
    end
    if (last && (std_kind[std_count-1] == 2'd2)) begin
      std_bin[std_count-1] = 1'b1;
    end
    std_mb_end = std_draw(0, 1) == 1;
  endtask

  initial begin
    std_slices = 0;
    std_seed   = 32'h2545_f491;
    std_rst_n  = 1'b0;
    std_want   = 1'b0;
    @(negedge clk);
    forever begin
      if (!std_rst_n || (u_emit_std.feed == 2'd3)) begin
        if (std_rst_n) begin
          std_slices++;
        end
        u_emit_std.first_r    = 1'b1;
        u_emit_stream.first_r = 1'b1;
        std_rst_n             = 1'b0;
        std_want              = 1'b0;
        std_position          = 12'(std_draw(1, 600));
        @(negedge clk);
        std_rst_n = 1'b1;
      end
      draw_segment();
      @(negedge clk);
    end
  end

  always #1 clk = !clk;

  // a regular bin first, the terminate bin of value 1 that closes the last macroblock last
  task automatic draw_slice();
    length = 4'($urandom_range(1, BINS));
    for (int index = 0; index < BINS; index++) begin
      kind[index]   = 2'($urandom_range(0, 2));
      bin[index]    = 1'($urandom_range(0, 1));
      ctx[index]    = 3'($urandom_range(0, 7));
      mb_end[index] = 1'($urandom_range(0, 1));
      if ((index == 0) && (kind[index] == 2'd1)) begin
        kind[index] = 2'd0;
      end
      if (index + 1 == 32'(length)) begin
        kind[index]   = 2'd2;
        bin[index]    = 1'b1;
        mb_end[index] = 1'b1;
      end else if (kind[index] == 2'd2) begin
        bin[index] = 1'b0;
      end
    end
    slice          = '0;
    slice.slice_qp = QP_W'($urandom_range(0, 51));
    slice.first_mb = MB_ADDR_W'($urandom_range(0, 1000));
    slice.job      = JOB_W'($urandom);
    position       = 8'($urandom_range(0, 40));
    mb_pick        = 4'($urandom_range(0, BINS));
    // The standard puts the first bit at the bypass bin 2, and stage 3 sees the segment of
    // bins 1 to 5 only at its end, with the first bit still the head and low at 540.
    if ($test$plusargs("first_put")) begin
      length         = 4'd9;
      kind           = 24'h8a_a192;
      bin            = 12'h534;
      ctx            = 36'h2_36fe_1d83;
      mb_end         = 12'hd65;
      slice.slice_qp = QP_W'(19);
      mb_pick        = 4'd3;
    end
  endtask

  initial begin
    if (!$value$plusargs("slices=%d", slices)) begin
      slices = 2000;
    end
    void'($urandom($urandom));
    longest      = 0;
    longest_core = 0;
    bits         = 0;
    seen         = 0;
    draw_slice();
    for (int count = 0; count < slices; count++) begin
      int cycle;
      int core_cycles;
      @(negedge clk);
      u_miter.first_r = 1'b1;
      u_join.first_r  = 1'b1;
      draw_slice();
      if ($test$plusargs("verbose")) begin
        $display(
            "slice %0d: length %0d kind %h bin %h ctx %h mb_end %h qp %0d position %0d pick %0d",
            count, length, kind, bin, ctx, mb_end, slice.slice_qp, position, mb_pick);
      end
      @(negedge clk);
      cycle       = 0;
      core_cycles = 0;
      while (!(u_miter.core_ended && u_miter.ref_ended && u_join.core_ended)
             && (cycle < DEADLINE + 4)) begin
        core_group     = REG_LANE_CNT_W'($urandom_range(1, REG_LANES));
        core_byp_group = BYP_LANE_CNT_W'($urandom_range(1, BYP_LANES));
        ref_group      = REG_LANE_CNT_W'($urandom_range(1, REG_LANES));
        ref_byp_group  = BYP_LANE_CNT_W'($urandom_range(1, BYP_LANES));
        @(negedge clk);
        cycle++;
        if (!u_miter.core_ended && !u_miter.u_slice.u_core.u_hpc.u_ctx.o_init_busy) begin
          core_cycles++;
        end
      end
      if (!(u_miter.core_ended && u_miter.ref_ended && u_join.core_ended)) begin
        $fatal(1, "slice %0d did not end", count);
      end
      if (!u_join.captured_r) begin
        $fatal(1, "slice %0d ended before the join took its contexts", count);
      end
      longest      = (cycle > longest) ? cycle : longest;
      longest_core = (core_cycles > longest_core) ? core_cycles : longest_core;
      bits += longint'(u_miter.core_stream_bits);
      seen += longint'(u_miter.core_seen);
    end
    $display("%0d slices, %0d stream bits, %0d followed bits seen, longest slice %0d cycles",
             slices, bits, seen, longest);
    $display("longest slice of the four-bin coder without its context initialization %0d cycles",
             longest_core);
    $display("%0d slices of random segments through the emit stage", std_slices);
    if (std_slices == 0) begin
      $fatal(1, "no slice of segments ended");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
