module alr_se_byp_queue
  import alr_pkg::*;
  import alr_se_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_abort,

    // bypass bins of the level engine
    input  logic       i_chunk_valid,
    input  byp_chunk_t i_chunk,
    output logic       o_room,

    // bypass channel
    output logic                      o_byp_valid,
    input  logic                      i_byp_ready,
    output logic [BYP_LANE_CNT_W-1:0] o_byp_count,
    output logic [     BYP_LANES-1:0] o_byp_bins,

    output logic o_busy,
    output logic o_idle
);

  localparam int unsigned COUNT_W = BYP_QUEUE_PTR_W + 1;

  logic                       run_valid_r;
  logic [  GEN_BYP_CNT_W-1:0] run_count_r;
  logic [        GEN_BYP-1:0] run_r;
  logic [BYP_QUEUE_DEPTH-1:0] queue_r;
  logic [BYP_QUEUE_PTR_W-1:0] wr_ptr_r;
  logic [BYP_QUEUE_PTR_W-1:0] rd_ptr_r;
  logic [        COUNT_W-1:0] count_r;
  logic                       drop;

  logic                       out_valid_r;
  logic [ BYP_LANE_CNT_W-1:0] out_count_r;
  logic [      BYP_LANES-1:0] out_r;

  logic [        GEN_BYP-1:0] run;
  logic                       load;
  logic [ BYP_LANE_CNT_W-1:0] take;
  logic [        COUNT_W-1:0] written;
  logic [        COUNT_W-1:0] pending;
  logic [BYP_QUEUE_DEPTH-1:0] queue_nxt;
  logic [      BYP_LANES-1:0] out_nxt;

  // room for the largest run behind the two in flight
  assign pending = (i_chunk_valid ? COUNT_W'(i_chunk.count) : '0)
                 + (run_valid_r ? COUNT_W'(run_count_r) : '0);
  assign o_room = 32'(count_r) + 32'(pending) + GEN_BYP <= BYP_QUEUE_DEPTH;

  // bins of one run: signs, then for a big level its unary prefix, a zero, its low bits msb
  // first and its sign
  always_comb begin
    logic [4:0] t;
    logic [3:0] bit_index;
    run       = '0;
    t         = '0;
    bit_index = '0;
    for (int j = 0; j < 8; j++) begin
      if (!i_chunk.big || j < 32'(i_chunk.lead)) begin
        run[j] = i_chunk.signs[j];
      end
    end
    for (int j = 0; j < GEN_BYP; j++) begin
      if (i_chunk.big && j >= 32'(i_chunk.lead)) begin
        t = 5'(j - 32'(i_chunk.lead));
        if (t < 5'(i_chunk.suffix_q)) begin
          run[j] = 1'b1;
        end else if (t == 5'(i_chunk.suffix_q)) begin
          run[j] = 1'b0;
        end else if (t <= 5'(2 * i_chunk.suffix_q)) begin
          bit_index = 4'(5'(2 * i_chunk.suffix_q) - t);
          run[j]    = i_chunk.suffix[bit_index];
        end else if (t == 5'(2 * i_chunk.suffix_q + 1)) begin
          run[j] = i_chunk.big_sign;
        end
      end
    end
  end

  assign drop = i_flush || i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= i_chunk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid) begin
      run_r       <= run;
      run_count_r <= i_chunk.count;
    end
  end

  // bit ring
  assign written = run_valid_r ? COUNT_W'(run_count_r) : '0;

  // Bins of the next macroblock may leave before the verdict on the one in front. The coder
  // takes them only after their own regular bins, which wait behind the regular barrier, and an
  // abort drops them on both sides.
  assign load = !out_valid_r || i_byp_ready;
  assign take = (count_r > COUNT_W'(BYP_LANES)) ? BYP_LANE_CNT_W'(BYP_LANES)
                                               : BYP_LANE_CNT_W'(count_r);

  always_comb begin
    queue_nxt = queue_r;
    for (int j = 0; j < GEN_BYP; j++) begin
      if (GEN_BYP_CNT_W'(j) < run_count_r) begin
        queue_nxt[wr_ptr_r+BYP_QUEUE_PTR_W'(j)] = run_r[j];
      end
    end
    for (int i = 0; i < BYP_LANES; i++) begin
      out_nxt[i] = (4'(i) < take) ? queue_r[rd_ptr_r+BYP_QUEUE_PTR_W'(i)] : 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_valid_r) begin
      queue_r <= queue_nxt;
    end
  end

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      out_valid_r <= 1'b0;
      out_count_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + BYP_QUEUE_PTR_W'(written);
      if (load) begin
        out_valid_r <= take != '0;
        out_count_r <= take;
        rd_ptr_r    <= rd_ptr_r + BYP_QUEUE_PTR_W'(take);
        count_r     <= count_r + written - COUNT_W'(take);
      end else begin
        count_r <= count_r + written;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && take != '0) begin
      out_r <= out_nxt;
    end
  end

  assign o_byp_valid = out_valid_r;
  assign o_byp_count = out_count_r;
  assign o_byp_bins = out_r;
  assign o_busy = i_chunk_valid || run_valid_r || (out_valid_r && i_byp_ready)
      || (!out_valid_r && take != '0);
  assign o_idle = !run_valid_r && !out_valid_r && count_r == '0;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || drop)
    o_byp_valid && !i_byp_ready |=> o_byp_valid && $stable(
      o_byp_count
  ) && $stable(
      o_byp_bins
  ))
  else $error("bypass transfer changed while stalled");

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_byp_valid |-> o_byp_count != '0 && 32'(o_byp_count) <= BYP_LANES)
  else $error("bypass transfer count out of range");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(count_r) + 32'(written) <= BYP_QUEUE_DEPTH)
  else $error("bypass queue overflow");

  a_run_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_chunk_valid |-> 32'(i_chunk.count) <= GEN_BYP)
  else $error("bypass run beyond its width");

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_byp_valid |-> !$isunknown(
      i_byp_ready
  ))
  else $error("bypass ready unknown");
`endif

endmodule
