module alr_cabac_hpc_ctx
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
#(
    parameter int unsigned CONTEXTS = CTX_COUNT
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic            i_start,
    input  logic [QP_W-1:0] i_slice_qp,
    input  logic            i_snap,
    input  logic            i_restore,
    output logic            o_init_busy,

    input  logic     [GROUP-1:0][CTX_W-1:0] i_read_ctx,
    output hpc_ctx_t [GROUP-1:0]            o_read_state,

    input logic     [GROUP-1:0]            i_write_valid,
    input logic     [GROUP-1:0][CTX_W-1:0] i_write_ctx,
    input hpc_ctx_t [GROUP-1:0]            i_write_state
);

  localparam int unsigned PRODUCT_W = 13;
  localparam int unsigned PRE_W = 10;

  hpc_ctx_t [         CONTEXTS-1:0]      ctx_r;
  hpc_ctx_t [         CONTEXTS-1:0]      ctx_snap_r;

  // init walk
  logic                                  walk_r;
  logic     [      INIT_STEP_W-1:0]      step_r;
  logic     [             QP_W-1:0]      qp_r;
  logic     [INIT_ROW_CONTEXTS-1:0][7:0] rom_m;
  logic     [INIT_ROW_CONTEXTS-1:0][7:0] rom_n;
  hpc_ctx_t [INIT_ROW_CONTEXTS-1:0]      init_state;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_restore) begin
      walk_r <= 1'b0;
      step_r <= '0;
    end else if (i_start) begin
      walk_r <= 1'b1;
      step_r <= '0;
    end else if (walk_r) begin
      walk_r <= 32'(step_r) != INIT_STEPS - 1;
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      qp_r <= (i_slice_qp > QP_W'(QP_MAX)) ? QP_W'(QP_MAX) : i_slice_qp;
    end
  end

  alr_cabac_init_rom #(
      .ROWS        (INIT_STEPS),
      .ROW_CONTEXTS(INIT_ROW_CONTEXTS)
  ) u_init_rom (
      .i_row(step_r),
      .o_m  (rom_m),
      .o_n  (rom_n)
  );

  // preCtxState = Clip3(1, 126, ((m * SliceQP) >> 4) + n)
  for (genvar index = 0; index < INIT_ROW_CONTEXTS; index++) begin : g_init
    logic signed [          6:0] m;
    logic signed [          7:0] n;
    logic signed [PRODUCT_W-1:0] product;
    logic signed [    PRE_W-1:0] pre;
    logic                        low;
    logic                        high;
    logic        [          6:0] clipped;

    // every m of the table lies within -31 to 49, which the table script checks, so m is cut to
    // 7 bits to narrow the multiplier
    assign m       = rom_m[index][6:0];
    assign n       = rom_n[index];
    assign product = m * $signed({1'b0, qp_r});
    assign pre     = PRE_W'(product >>> 4) + PRE_W'(n);

    // below 1 or above 126
    assign low     = pre[PRE_W-1] || (pre == '0);
    assign high    = !pre[PRE_W-1] && ((pre[PRE_W-2:7] != '0) || (&pre[6:0]));

    always_comb begin
      if (low) begin
        clipped = 7'd1;
      end else if (high) begin
        clipped = 7'd126;
      end else begin
        clipped = pre[6:0];
      end
    end

    // valMPS is preCtxState > 63, and pStateIdx is then preCtxState - 64, else 63 - preCtxState
    assign init_state[index].mps   = clipped[6];
    assign init_state[index].state = clipped[6] ? clipped[5:0] : ~clipped[5:0];
  end

  // reads
  for (genvar lane = 0; lane < GROUP; lane++) begin : g_read
    assign o_read_state[lane] = ctx_r[i_read_ctx[lane]];
  end

  // The contexts are not reset, because every slice starts with their initialization. Of
  // two lanes writing one context the higher wins, as it holds the later bin.
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (i_restore) begin
        ctx_r[index] <= ctx_snap_r[index];
      end else if (walk_r && (32'(step_r) == index / INIT_ROW_CONTEXTS)) begin
        ctx_r[index] <= init_state[index%INIT_ROW_CONTEXTS];
      end else begin
        for (int lane = 0; lane < GROUP; lane++) begin
          if (i_write_valid[lane] && (32'(i_write_ctx[lane]) == index)) begin
            ctx_r[index] <= i_write_state[lane];
          end
        end
      end
    end
  end

  // contexts at the start of the macroblock that can still be aborted
  always_ff @(posedge i_clk) begin
    if (i_snap) begin
      ctx_snap_r <= ctx_r;
    end
  end

  assign o_init_busy = walk_r;

`ifndef SYNTHESIS
  logic write_in_range;

  always_comb begin
    write_in_range = 1'b1;
    for (int lane = 0; lane < GROUP; lane++) begin
      write_in_range &= !i_write_valid[lane] || (32'(i_write_ctx[lane]) < CONTEXTS);
    end
  end

  a_no_write_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (|i_write_valid) |-> !o_init_busy)
  else $error("context written during initialization");

  a_snap_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_snap |-> !o_init_busy && !i_restore)
  else $error("context snapshot during initialization or restore");

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !o_init_busy)
  else $error("slice start during initialization");

  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (|i_write_valid) |-> write_in_range)
  else $error("write to a context beyond the table");
`endif

endmodule
