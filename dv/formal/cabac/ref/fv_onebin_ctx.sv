module fv_onebin_ctx
  import alr_pkg::*;
  import fv_onebin_pkg::*;
#(
    parameter int unsigned CONTEXTS  = CTX_COUNT,
    parameter bit          FREE_INIT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic i_op_valid,
    input op_t  i_op,

    output logic o_init_busy,
    output logic o_init_done,

    output logic      o_op_valid,
    output arith_op_t o_op
);

  localparam int unsigned PRODUCT_W = 15;
  localparam int unsigned PRE_W = 11;

  ctx_state_t [         CONTEXTS-1:0]              ctx_r;

  // slice start initialisation
  logic                                            init_busy_r;
  logic                                            init_busy_nxt;
  logic       [       INIT_ROW_W-1:0]              init_row_r;
  logic       [       INIT_ROW_W-1:0]              init_row_nxt;
  logic       [             QP_W-1:0]              init_qp_r;
  logic                                            rom_valid_r;
  logic       [       INIT_ROW_W-1:0]              rom_row_r;
  logic       [INIT_ROW_CONTEXTS-1:0][        7:0] rom_m;
  logic       [INIT_ROW_CONTEXTS-1:0][        7:0] rom_n;
  logic       [INIT_ROW_CONTEXTS-1:0][        7:0] rom_m_r;
  logic       [INIT_ROW_CONTEXTS-1:0][        7:0] rom_n_r;
  ctx_state_t [INIT_ROW_CONTEXTS-1:0]              init_state;
  logic                                            init_done_r;
  logic                                            start;

  // bin step
  ctx_state_t                                      current;
  ctx_state_t                                      updated;
  logic                                            lps;
  logic       [                  3:0][        7:0] range_lps;
  logic       [                  3:0][RANGE_W-1:0] range_lps_norm;
  logic       [                  3:0][SHIFT_W-1:0] lps_shift;
  logic       [          STATE_W-1:0]              next_lps;
  logic                                            bin_step;
  logic                                            op_valid_r;
  arith_op_t                                       op_r;
  arith_op_t                                       op_nxt;

  assign start    = i_op_valid && (i_op.kind == OP_INIT);
  assign bin_step = i_op_valid && (i_op.kind == OP_BIN);

  // row walk
  always_comb begin
    init_busy_nxt = init_busy_r;
    init_row_nxt  = init_row_r;
    if (FREE_INIT) begin
      init_busy_nxt = 1'b0;
    end else if (start) begin
      init_busy_nxt = 1'b1;
      init_row_nxt  = '0;
    end else if (init_busy_r) begin
      init_row_nxt  = init_row_r + 1'b1;
      init_busy_nxt = 32'(init_row_r) != INIT_ROWS - 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      init_busy_r <= 1'b0;
      init_row_r  <= '0;
      rom_valid_r <= 1'b0;
      init_done_r <= 1'b0;
    end else begin
      init_busy_r <= init_busy_nxt;
      init_row_r  <= init_row_nxt;
      rom_valid_r <= init_busy_r;
      init_done_r <= FREE_INIT ? start : rom_valid_r && (32'(rom_row_r) == INIT_ROWS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      init_qp_r <= (i_op.slice.slice_qp > QP_W'(QP_MAX)) ? QP_W'(QP_MAX) : i_op.slice.slice_qp;
    end
  end

  alr_cabac_init_rom u_init_rom (
      .i_row(init_row_r),
      .o_m  (rom_m),
      .o_n  (rom_n)
  );

  always_ff @(posedge i_clk) begin
    if (init_busy_r) begin
      rom_row_r <= init_row_r;
      rom_m_r   <= rom_m;
      rom_n_r   <= rom_n;
    end
  end

  // preCtxState = Clip3(1, 126, ((m * SliceQP) >> 4) + n)
  for (genvar lane = 0; lane < INIT_ROW_CONTEXTS; lane++) begin : g_init
    logic signed [PRODUCT_W-1:0] product;
    logic signed [    PRE_W-1:0] pre;
    logic        [          6:0] clipped;

    assign product = $signed(rom_m_r[lane]) * $signed({1'b0, init_qp_r});
    assign pre     = PRE_W'(product >>> 4) + PRE_W'($signed(rom_n_r[lane]));

    always_comb begin
      if (pre < PRE_W'(1)) begin
        clipped = 7'd1;
      end else if (pre > PRE_W'(126)) begin
        clipped = 7'd126;
      end else begin
        clipped = pre[6:0];
      end
      init_state[lane].mps = clipped > 7'd63;
      init_state[lane].state = clipped > 7'd63 ? STATE_W'(clipped - 7'd64) : STATE_W'(7'd63 - clipped);
    end
  end

  // context read and transition
  assign current = ctx_r[i_op.ctx];
  assign lps     = i_op.bin != current.mps;

  fv_onebin_lps u_lps (
      .i_state         (current.state),
      .o_range_lps     (range_lps),
      .o_range_lps_norm(range_lps_norm),
      .o_lps_shift     (lps_shift),
      .o_next_lps      (next_lps)
  );

  always_comb begin
    updated = current;
    if (!lps) begin
      if (current.state < STATE_W'(62)) begin
        updated.state = current.state + 1'b1;
      end
    end else begin
      updated.state = next_lps;
      if (current.state == '0) begin
        updated.mps = !current.mps;
      end
    end
  end

  // No reset, because every context is written by the slice start before its first bin. With
  // FREE_INIT the slice start keeps the contexts, which then start free.
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (rom_valid_r && (32'(rom_row_r) == index / INIT_ROW_CONTEXTS)) begin
        ctx_r[index] <= init_state[index%INIT_ROW_CONTEXTS];
      end else if (bin_step && (32'(i_op.ctx) == index)) begin
        ctx_r[index] <= updated;
      end
    end
  end

  always_comb begin
    op_nxt.kind           = i_op.kind;
    op_nxt.bin            = i_op.bin;
    op_nxt.lps            = lps;
    op_nxt.range_lps      = range_lps;
    op_nxt.range_lps_norm = range_lps_norm;
    op_nxt.lps_shift      = lps_shift;
    op_nxt.mb_last        = i_op.mb_last;
    op_nxt.slice          = i_op.slice;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      op_r <= op_nxt;
    end
  end

  assign o_op_valid  = op_valid_r;
  assign o_op        = op_r;
  assign o_init_busy = init_busy_r || rom_valid_r;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  a_no_bin_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    bin_step |-> !init_busy_r && !rom_valid_r)
  else $error("bin coded while contexts are initialised");

  a_init_not_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    start |-> !init_busy_r && !rom_valid_r)
  else $error("slice start during context initialisation");

  a_state_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    bin_step |-> current.state <= STATE_W'(62))
  else $error("context %0d in state %0d", i_op.ctx, current.state);
`endif

endmodule
