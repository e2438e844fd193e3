module alr_se_reg_queue
  import alr_pkg::*;
  import alr_se_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_abort,

    // entries behind a macroblock that can still be aborted wait for its verdict
    input  logic i_barrier_release,
    output logic o_mb_end_taken,

    // chunks from the generator
    input  logic       i_chunk_valid,
    input  reg_chunk_t i_chunk,
    output logic       o_room,
    output logic       o_info_room,

    // regular channel
    output logic                            o_reg_valid,
    input  logic                            i_reg_ready,
    output logic       [REG_LANE_CNT_W-1:0] o_reg_count,
    output reg_entry_t [     REG_LANES-1:0] o_reg_entries,

    output logic o_busy,
    output logic o_idle
);

  localparam int unsigned COUNT_W = REG_QUEUE_PTR_W + 1;
  localparam int unsigned INFO_COUNT_W = INFO_PTR_W + 1;

  lane_t                             queue_r         [REG_QUEUE_DEPTH];
  logic        [REG_QUEUE_PTR_W-1:0] wr_ptr_r;
  logic        [REG_QUEUE_PTR_W-1:0] rd_ptr_r;
  logic        [        COUNT_W-1:0] count_r;
  slice_info_t                       info_r          [     INFO_DEPTH];
  logic        [     INFO_PTR_W-1:0] info_wr_r;
  logic        [     INFO_PTR_W-1:0] info_rd_r;
  logic        [   INFO_COUNT_W-1:0] info_count_r;

  logic        [        COUNT_W-1:0] rd_total_r;
  logic        [        COUNT_W-1:0] wr_total_r;
  logic        [        COUNT_W-1:0] barrier_r;
  logic                              barrier_valid_r;
  logic        [        COUNT_W-1:0] allowed;
  logic        [        COUNT_W-1:0] available;
  logic                              drop;

  logic                              out_valid_r;
  logic        [ REG_LANE_CNT_W-1:0] out_count_r;
  reg_entry_t  [      REG_LANES-1:0] out_r;

  logic                              load;
  logic        [ REG_LANE_CNT_W-1:0] take;
  logic        [        COUNT_W-1:0] written;
  logic        [        COUNT_W-1:0] pending;
  logic        [   INFO_COUNT_W-1:0] info_pushed;
  logic        [   INFO_COUNT_W-1:0] info_popped;
  reg_entry_t  [      REG_LANES-1:0] out_nxt;

  // room for a full chunk behind the one in flight
  assign pending     = i_chunk_valid ? COUNT_W'(i_chunk.count) : '0;
  assign o_room      = 32'(count_r) + 32'(pending) + GEN_LANES <= REG_QUEUE_DEPTH;
  assign o_info_room = 32'(info_count_r) + 32'(i_chunk_valid && i_chunk.info_push) < INFO_DEPTH;

  assign written     = i_chunk_valid ? COUNT_W'(i_chunk.count) : '0;
  assign info_pushed = INFO_COUNT_W'(i_chunk_valid && i_chunk.info_push);

  assign drop        = i_flush || i_abort;

  // barrier after the last entry of a macroblock above the safe bound
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      barrier_valid_r <= 1'b0;
      barrier_r       <= '0;
    end else if (i_chunk_valid && i_chunk.mark) begin
      barrier_valid_r <= 1'b1;
      barrier_r       <= wr_total_r + written;
    end else if (i_barrier_release) begin
      barrier_valid_r <= 1'b0;
    end
  end

  assign allowed = barrier_r - rd_total_r;
  assign available = (barrier_valid_r && allowed < count_r) ? allowed : count_r;

  // transfer register, loaded whenever it is empty or taken
  assign load = !out_valid_r || i_reg_ready;
  assign take = (available > COUNT_W'(REG_LANES)) ? REG_LANE_CNT_W'(REG_LANES)
                                                   : REG_LANE_CNT_W'(available);

  always_comb begin
    lane_t                  lane;
    logic  [INFO_PTR_W-1:0] info_index;
    info_index  = info_rd_r;
    info_popped = '0;
    out_nxt     = '0;
    for (int i = 0; i < REG_LANES; i++) begin
      lane                    = queue_r[rd_ptr_r+REG_QUEUE_PTR_W'(i)];
      out_nxt[i].kind         = lane.kind;
      out_nxt[i].bin          = lane.bin;
      out_nxt[i].ctx          = lane.ctx;
      out_nxt[i].bypass_count = lane.bypass_count;
      out_nxt[i].mb_end       = lane.mb_end;
      out_nxt[i].waited       = lane.waited;
      out_nxt[i].pcm          = lane.pcm;
      if (3'(i) < take && (lane.kind == REG_SLICE_START || lane.kind == REG_SLICE_END)) begin
        out_nxt[i].slice = info_r[info_index];
        info_index       = info_index + 1'b1;
        info_popped      = info_popped + 1'b1;
      end
    end
    if (!load) begin
      info_popped = '0;
    end
  end

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      wr_total_r   <= '0;
      rd_total_r   <= '0;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      info_wr_r    <= '0;
      info_rd_r    <= '0;
      info_count_r <= '0;
      out_valid_r  <= 1'b0;
      out_count_r  <= '0;
    end else begin
      wr_total_r   <= wr_total_r + written;
      wr_ptr_r     <= wr_ptr_r + REG_QUEUE_PTR_W'(written);
      info_wr_r    <= info_wr_r + INFO_PTR_W'(info_pushed);
      info_rd_r    <= info_rd_r + INFO_PTR_W'(info_popped);
      info_count_r <= info_count_r + info_pushed - info_popped;
      if (load) begin
        out_valid_r <= take != '0;
        out_count_r <= take;
        rd_ptr_r    <= rd_ptr_r + REG_QUEUE_PTR_W'(take);
        rd_total_r  <= rd_total_r + COUNT_W'(take);
        count_r     <= count_r + written - COUNT_W'(take);
      end else begin
        count_r <= count_r + written;
      end
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (i_chunk_valid) begin
      for (int k = 0; k < GEN_LANES; k++) begin
        if (4'(k) < i_chunk.count) begin
          queue_r[wr_ptr_r+REG_QUEUE_PTR_W'(k)] <= i_chunk.lane[k];
        end
      end
      if (i_chunk.info_push) begin
        info_r[info_wr_r] <= i_chunk.info;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && take != '0) begin
      for (int i = 0; i < REG_LANES; i++) begin
        out_r[i] <= (3'(i) < take) ? out_nxt[i] : '0;
      end
    end
  end

  assign o_reg_valid = out_valid_r;
  assign o_reg_count = out_count_r;
  assign o_reg_entries = out_r;
  assign o_mb_end_taken = out_valid_r && i_reg_ready && (|{
      out_r[0].mb_end, out_r[1].mb_end, out_r[2].mb_end, out_r[3].mb_end
  });
  assign o_busy = i_chunk_valid || (out_valid_r && i_reg_ready) || (!out_valid_r && take != '0);
  assign o_idle = !out_valid_r && count_r == '0 && info_count_r == '0;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    o_reg_valid && !i_reg_ready |=> o_reg_valid && $stable(
      o_reg_count
  ) && $stable(
      o_reg_entries
  ))
  else $error("regular transfer changed while stalled");

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_reg_valid |-> o_reg_count != '0 && 32'(o_reg_count) <= REG_LANES)
  else $error("regular transfer count out of range");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(count_r) + 32'(written) <= REG_QUEUE_DEPTH)
  else $error("regular queue overflow");

  a_info_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    info_popped <= info_count_r && 32'(info_count_r) <= INFO_DEPTH)
  else $error("slice token without its slice info");

  a_barrier_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    barrier_valid_r |-> allowed <= count_r)
  else $error("regular entry of the next macroblock sent before the verdict");

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_reg_valid |-> !$isunknown(
      i_reg_ready
  ))
  else $error("regular ready unknown");
`endif

endmodule
