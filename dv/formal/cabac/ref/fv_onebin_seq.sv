module fv_onebin_seq
  import alr_pkg::*;
  import fv_onebin_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                            i_reg_valid,
    output logic                            o_reg_pop,
    input  logic       [REG_LANE_CNT_W-1:0] i_reg_count,
    input  reg_entry_t [     REG_LANES-1:0] i_reg_entries,

    input  logic                      i_byp_valid,
    output logic                      o_byp_pop,
    input  logic [BYP_LANE_CNT_W-1:0] i_byp_count,
    input  logic [     BYP_LANES-1:0] i_byp_bins,

    input logic i_credit_ok,
    input logic i_init_done,

    output logic o_op_valid,
    output op_t  o_op,
    output logic o_busy
);

  localparam int unsigned REG_INDEX_W = $clog2(REG_LANES);
  localparam int unsigned BYP_INDEX_W = $clog2(BYP_LANES);

  logic                         in_slice_r;
  logic                         in_slice_nxt;
  logic                         init_wait_r;
  logic                         init_wait_nxt;
  logic                         flush_pending_r;
  logic                         flush_pending_nxt;
  logic                         terminated_r;
  logic                         terminated_nxt;
  logic                         mb_end_pending_r;
  logic                         mb_end_pending_nxt;
  logic       [BYP_COUNT_W-1:0] bypass_left_r;
  logic       [BYP_COUNT_W-1:0] bypass_left_nxt;
  logic       [REG_INDEX_W-1:0] reg_index_r;
  logic       [REG_INDEX_W-1:0] reg_index_nxt;
  logic       [BYP_INDEX_W-1:0] byp_index_r;
  logic       [BYP_INDEX_W-1:0] byp_index_nxt;
  logic                         op_valid_r;
  logic                         op_valid_nxt;
  op_t                          op_r;
  op_t                          op_nxt;

  reg_entry_t                   entry;
  logic                         issue;
  logic                         take_entry;
  logic                         take_bypass;
  logic                         entry_last;
  logic                         bypass_last;

  assign entry       = i_reg_entries[reg_index_r];
  assign entry_last  = ({1'b0, reg_index_r} + 1'b1) == i_reg_count;
  assign bypass_last = ({1'b0, byp_index_r} + 1'b1) == i_byp_count;

  // next step
  always_comb begin
    issue              = 1'b0;
    take_entry         = 1'b0;
    take_bypass        = 1'b0;
    in_slice_nxt       = in_slice_r;
    init_wait_nxt      = init_wait_r && !i_init_done;
    flush_pending_nxt  = flush_pending_r;
    terminated_nxt     = terminated_r;
    mb_end_pending_nxt = mb_end_pending_r;
    bypass_left_nxt    = bypass_left_r;
    op_nxt             = op_r;

    if (i_credit_ok && !init_wait_r) begin
      if (flush_pending_r) begin
        issue              = 1'b1;
        flush_pending_nxt  = 1'b0;
        op_nxt.kind        = OP_FLUSH;
        op_nxt.mb_last     = mb_end_pending_r && (bypass_left_r == '0);
        mb_end_pending_nxt = mb_end_pending_r && (bypass_left_r != '0);
      end else if (bypass_left_r != '0) begin
        if (i_byp_valid) begin
          issue           = 1'b1;
          take_bypass     = 1'b1;
          bypass_left_nxt = bypass_left_r - 1'b1;
          op_nxt.kind     = OP_BYPASS;
          op_nxt.bin      = i_byp_bins[byp_index_r];
          op_nxt.mb_last  = mb_end_pending_r && (bypass_left_r == BYP_COUNT_W'(1));
          if (bypass_left_r == BYP_COUNT_W'(1)) begin
            mb_end_pending_nxt = 1'b0;
          end
        end
      end else if (i_reg_valid) begin
        take_entry         = 1'b1;
        issue              = in_slice_r || (entry.kind == REG_SLICE_START);
        bypass_left_nxt    = issue ? entry.bypass_count : '0;
        op_nxt.bin         = entry.bin;
        op_nxt.ctx         = entry.ctx;
        op_nxt.slice       = entry.slice;
        op_nxt.mb_last     = entry.mb_end && (entry.bypass_count == '0);
        mb_end_pending_nxt = entry.mb_end && (entry.bypass_count != '0);
        unique case (entry.kind)
          REG_SLICE_START: begin
            op_nxt.kind        = OP_INIT;
            op_nxt.mb_last     = 1'b0;
            mb_end_pending_nxt = 1'b0;
            in_slice_nxt       = 1'b1;
            init_wait_nxt      = 1'b1;
            terminated_nxt     = 1'b0;
          end
          REG_BIN: begin
            op_nxt.kind = OP_BIN;
          end
          REG_TERMINATE: begin
            op_nxt.kind = OP_TERM;
            if (entry.bin) begin
              // the flush step carries the macroblock end
              flush_pending_nxt  = issue;
              terminated_nxt     = 1'b1;
              op_nxt.mb_last     = 1'b0;
              mb_end_pending_nxt = entry.mb_end;
            end
          end
          default: begin
            op_nxt.kind        = OP_END;
            op_nxt.mb_last     = 1'b0;
            mb_end_pending_nxt = 1'b0;
            in_slice_nxt       = 1'b0;
          end
        endcase
        if (!issue) begin
          mb_end_pending_nxt = mb_end_pending_r;
          terminated_nxt     = terminated_r;
        end
      end
    end
  end

  // group indices
  always_comb begin
    reg_index_nxt = reg_index_r;
    byp_index_nxt = byp_index_r;
    o_reg_pop     = 1'b0;
    o_byp_pop     = 1'b0;
    if (take_entry) begin
      o_reg_pop     = entry_last;
      reg_index_nxt = entry_last ? '0 : reg_index_r + 1'b1;
    end
    if (take_bypass) begin
      o_byp_pop     = bypass_last;
      byp_index_nxt = bypass_last ? '0 : byp_index_r + 1'b1;
    end
  end

  assign op_valid_nxt = issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_slice_r       <= 1'b0;
      init_wait_r      <= 1'b0;
      flush_pending_r  <= 1'b0;
      terminated_r     <= 1'b0;
      mb_end_pending_r <= 1'b0;
      bypass_left_r    <= '0;
      reg_index_r      <= '0;
      byp_index_r      <= '0;
      op_valid_r       <= 1'b0;
    end else begin
      in_slice_r       <= in_slice_nxt;
      init_wait_r      <= init_wait_nxt;
      flush_pending_r  <= flush_pending_nxt;
      terminated_r     <= terminated_nxt;
      mb_end_pending_r <= mb_end_pending_nxt;
      bypass_left_r    <= bypass_left_nxt;
      reg_index_r      <= reg_index_nxt;
      byp_index_r      <= byp_index_nxt;
      op_valid_r       <= op_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      op_r <= op_nxt;
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op = op_r;
  assign o_busy = op_valid_r || init_wait_r || flush_pending_r
      || ((bypass_left_r != '0) && i_byp_valid) || i_reg_valid;

`ifndef SYNTHESIS
  a_reg_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_valid |-> (i_reg_count != '0) && (32'(i_reg_count) <= REG_LANES))
  else $error("regular group count %0d out of range", i_reg_count);

  a_byp_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_byp_valid |-> (i_byp_count != '0) && (32'(i_byp_count) <= BYP_LANES))
  else $error("bypass group count %0d out of range", i_byp_count);

  a_start_outside_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take_entry && !in_slice_r |-> entry.kind == REG_SLICE_START)
  else $error("entry kind %0d outside a slice", entry.kind);

  a_start_inside_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take_entry && in_slice_r |-> entry.kind != REG_SLICE_START)
  else $error("slice start inside a slice");

  a_end_after_terminate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take_entry && in_slice_r && (entry.kind == REG_SLICE_END) |-> terminated_r)
  else $error("slice end without a terminating bin of one");

  a_bins_before_terminate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take_entry && in_slice_r && (entry.kind inside {REG_BIN, REG_TERMINATE}) |-> !terminated_r)
  else $error("bin after the terminating bin");

  a_bypass_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) take_bypass |-> in_slice_r)
  else $error("bypass bin outside a slice");

  a_ctx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    take_entry && (entry.kind == REG_BIN) |-> 32'(entry.ctx) < CTX_COUNT)
  else $error("context index %0d beyond %0d", entry.ctx, CTX_COUNT);
`endif

endmodule
