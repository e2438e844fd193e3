module alr_cabac_front
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                            i_reg_valid,
    output logic                            o_reg_pop,
    input  logic       [REG_LANE_CNT_W-1:0] i_reg_count,
    input  reg_entry_t [     REG_LANES-1:0] i_reg_entries,
    input  logic                            i_reg_through,
    input  logic       [REG_LANE_CNT_W-1:0] i_reg_offered_count,
    input  reg_entry_t [     REG_LANES-1:0] i_reg_offered,

    output logic                          o_bin_valid,
    input  logic                          i_bin_ready,
    output logic     [REG_LANE_CNT_W-1:0] o_bin_count,
    output hpc_bin_t [         GROUP-1:0] o_bins,
    output logic                          o_bins_waited,

    output logic                    o_token_valid,
    input  logic                    i_token_ready,
    output seg_kind_e               o_token_kind,
    output slice_info_t             o_token_slice,
    output logic        [PIX_W-1:0] o_token_pcm,
    output logic                    o_token_pcm_last,

    output logic o_busy
);

  localparam int unsigned INDEX_W = $clog2(REG_LANES);

  logic       [       INDEX_W-1:0] index_r;
  logic       [       INDEX_W-1:0] index_nxt;

  reg_entry_t [     REG_LANES-1:0] lanes;
  logic       [     REG_LANES-1:0] lane_bin;
  logic       [REG_LANE_CNT_W-1:0] remaining;
  logic       [REG_LANE_CNT_W-1:0] run;
  logic                            head_token;
  logic                            load;
  logic                            take_token;

  // Entries from the current index on. A group offered straight from the input is at index 0,
  // so it skips the rotation and the count subtract, which keeps the context read from the input
  // port short.
  always_comb begin
    remaining = i_reg_through ? i_reg_offered_count : i_reg_count - REG_LANE_CNT_W'(index_r);
    for (int lane = 0; lane < REG_LANES; lane++) begin
      lanes[lane] = i_reg_through ? i_reg_offered[lane]
                                  : i_reg_entries[(32'(index_r)+lane)%REG_LANES];
      lane_bin[lane] = (lane < 32'(remaining)) && (lanes[lane].kind inside {REG_BIN, REG_TERMINATE});
    end
  end

  // bins up to the next token or through the end of the macroblock
  always_comb begin
    run = REG_LANE_CNT_W'(REG_LANES);
    for (int lane = REG_LANES - 1; lane >= 0; lane--) begin
      if (!lane_bin[lane]) begin
        run = REG_LANE_CNT_W'(lane);
      end else if (lanes[lane].mb_end) begin
        run = REG_LANE_CNT_W'(lane + 1);
      end
    end
  end

  // The context of a terminate bin is passed on as it comes, because every context match in
  // stage 1 also compares the kind.
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      o_bins[lane].coding.kind = (lanes[lane].kind == REG_TERMINATE) ? KIND_TERMINATE
                                                                     : KIND_REGULAR;
      o_bins[lane].coding.ctx = lanes[lane].ctx;
      o_bins[lane].bin = lanes[lane].bin;
      o_bins[lane].tag.bypass_count = lanes[lane].bypass_count;
      o_bins[lane].tag.mb_end = lanes[lane].mb_end;
    end
  end

  // The bins go to the range coder's window in the cycle they reach the head, without a
  // register, so that the window reads their contexts at once. A token leaves only once the
  // bins before it have gone into the range coder.
  assign head_token  = i_reg_valid && !lane_bin[0];
  assign o_bin_valid = i_reg_valid && lane_bin[0];
  assign load        = o_bin_valid && i_bin_ready;
  assign take_token  = head_token && i_token_ready;

  always_comb begin
    index_nxt = index_r;
    o_reg_pop = 1'b0;
    if (load) begin
      o_reg_pop = (run == remaining);
      index_nxt = o_reg_pop ? '0 : index_r + INDEX_W'(run);
    end else if (take_token) begin
      o_reg_pop = (remaining == REG_LANE_CNT_W'(1));
      index_nxt = o_reg_pop ? '0 : index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      index_r <= '0;
    end else begin
      index_r <= index_nxt;
    end
  end

  assign o_bin_count      = run;
  assign o_bins_waited    = lanes[run-1'b1].mb_end && lanes[run-1'b1].waited;
  assign o_token_valid    = head_token;
  assign o_token_slice    = lanes[0].slice;
  assign o_token_pcm      = lanes[0].pcm;
  assign o_token_pcm_last = lanes[0].bin;

  always_comb begin
    unique case (lanes[0].kind)
      REG_SLICE_START: o_token_kind = SEG_START;
      REG_PCM:         o_token_kind = SEG_PCM;
      default:         o_token_kind = SEG_END;
    endcase
  end
  assign o_busy = load || take_token;

`ifndef SYNTHESIS
  a_reg_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_valid && !i_reg_through |-> (i_reg_count != '0) && (32'(i_reg_count) <= REG_LANES))
  else $error("regular group count %0d out of range", i_reg_count);

  a_offered_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_valid && i_reg_through |-> (i_reg_offered_count != '0)
        && (32'(i_reg_offered_count) <= REG_LANES))
  else $error("offered group count %0d out of range", i_reg_offered_count);

  a_index_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_reg_valid && !i_reg_through |-> REG_LANE_CNT_W'(index_r) < i_reg_count)
  else $error("group index %0d beyond its count", index_r);

  a_through_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_reg_valid && i_reg_through |-> index_r == '0)
  else $error("offered group loaded at index %0d", index_r);
`endif

endmodule
