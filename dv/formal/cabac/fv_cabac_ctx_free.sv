// Takes the place of alr_cabac_hpc_ctx in the coder miter. The contexts are kept, read, written
// and saved as there, but a slice start leaves them as they are, so both coders start from the
// same free contexts without the 15-cycle walk in front of every bounded trace.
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

  hpc_ctx_t [CONTEXTS-1:0] ctx_r;
  hpc_ctx_t [CONTEXTS-1:0] ctx_snap_r;
  logic                    unused;

  assign unused = ^{i_rst_n, i_flush, i_start, i_slice_qp};

  for (genvar lane = 0; lane < GROUP; lane++) begin : g_read
    assign o_read_state[lane] = ctx_r[i_read_ctx[lane]];
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (i_restore) begin
        ctx_r[index] <= ctx_snap_r[index];
      end else begin
        for (int lane = 0; lane < GROUP; lane++) begin
          if (i_write_valid[lane] && (32'(i_write_ctx[lane]) == index)) begin
            ctx_r[index] <= i_write_state[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_snap) begin
      ctx_snap_r <= ctx_r;
    end
  end

  assign o_init_busy = 1'b0;

endmodule
