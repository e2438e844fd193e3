// Runs the coder miter on random slices with the design's own range coder, low update and
// context initialization, and a random SliceQP. Its properties run as concurrent assertions.
module tb_cabac_miter;
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;

  localparam int unsigned BINS = 12;
  localparam int unsigned DEADLINE = 160;

  logic                                 clk = 1'b0;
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
  endtask

  initial begin
    if (!$value$plusargs("slices=%d", slices)) begin
      slices = 2000;
    end
    void'($urandom($urandom));
    longest = 0;
    longest_core = 0;
    bits    = 0;
    seen    = 0;
    draw_slice();
    for (int count = 0; count < slices; count++) begin
      int cycle;
      int core_cycles;
      @(negedge clk);
      u_miter.first_r = 1'b1;
      draw_slice();
      @(negedge clk);
      cycle = 0;
      core_cycles = 0;
      while (!(u_miter.core_ended && u_miter.ref_ended) && (cycle < DEADLINE + 4)) begin
        core_group     = REG_LANE_CNT_W'($urandom_range(1, REG_LANES));
        core_byp_group = BYP_LANE_CNT_W'($urandom_range(1, BYP_LANES));
        ref_group      = REG_LANE_CNT_W'($urandom_range(1, REG_LANES));
        ref_byp_group  = BYP_LANE_CNT_W'($urandom_range(1, BYP_LANES));
        @(negedge clk);
        cycle++;
        if (!u_miter.core_ended && !u_miter.u_core.u_hpc.u_ctx.o_init_busy) begin
          core_cycles++;
        end
      end
      if (!(u_miter.core_ended && u_miter.ref_ended)) begin
        $fatal(1, "slice %0d did not end", count);
      end
      longest = (cycle > longest) ? cycle : longest;
      longest_core = (core_cycles > longest_core) ? core_cycles : longest_core;
      bits += longint'(u_miter.core_stream_bits);
      seen += longint'(u_miter.core_seen);
    end
    $display("%0d slices, %0d stream bits, %0d followed bits seen, longest slice %0d cycles",
             slices, bits, seen, longest);
    $display("longest slice of the four-bin coder without its context initialization %0d cycles",
             longest_core);
    $display("TEST PASSED");
    $finish;
  end

endmodule
