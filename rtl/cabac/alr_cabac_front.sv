module alr_cabac_front
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic                            i_offer_valid,
    output logic                            o_offer_take,
    input  logic       [REG_LANE_CNT_W-1:0] i_offer_count,
    input  reg_entry_t [     REG_LANES-1:0] i_offer_entries,

    input  logic                            i_fifo_valid,
    output logic                            o_fifo_pop,
    input  logic       [REG_LANE_CNT_W-1:0] i_fifo_count,
    input  reg_entry_t [     REG_LANES-1:0] i_fifo_entries,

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

    output logic o_holding,
    output logic o_busy
);

  // head group, shifted so that its next entry is lane 0
  logic                            head_valid_r;
  logic                            head_valid_nxt;
  logic       [REG_LANE_CNT_W-1:0] head_count_r;
  logic       [REG_LANE_CNT_W-1:0] head_count_nxt;
  reg_entry_t [     REG_LANES-1:0] head_r;
  reg_entry_t [     REG_LANES-1:0] head_nxt;
  logic                            head_load;

  logic                            group_valid;
  reg_entry_t [     REG_LANES-1:0] lanes;
  reg_entry_t [     REG_LANES-1:0] shifted;
  logic       [     REG_LANES-1:0] lane_bin;
  logic       [REG_LANE_CNT_W-1:0] remaining;
  logic       [REG_LANE_CNT_W-1:0] run;
  logic       [REG_LANE_CNT_W-1:0] used;
  logic       [REG_LANE_CNT_W-1:0] left;
  logic                            finished;
  logic                            head_token;
  logic                            load;
  logic                            take_token;

  // The lanes come from the head register, or from the offered group while the head is empty.
  // Both are registers, so the context read of stage 1 follows a single select.
  always_comb begin
    group_valid = head_valid_r || i_offer_valid;
    remaining   = head_valid_r ? head_count_r : i_offer_count;
    lanes       = head_valid_r ? head_r : i_offer_entries;
    for (int lane = 0; lane < REG_LANES; lane++) begin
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

  // The bins go to the range coder's window in the cycle they reach the head, so that the window
  // reads their contexts at once. A token leaves only once the bins before it have gone into the
  // range coder.
  assign head_token  = group_valid && !lane_bin[0];
  assign o_bin_valid = group_valid && lane_bin[0];
  assign load        = o_bin_valid && i_bin_ready;
  assign take_token  = head_token && i_token_ready;
  assign used        = load ? run : REG_LANE_CNT_W'(take_token);
  assign left        = remaining - used;
  assign finished    = (used != '0) && (left == '0);

  always_comb begin
    shifted = '0;
    for (int lane = 0; lane < REG_LANES; lane++) begin
      if (lane + 32'(used) < REG_LANES) begin
        shifted[lane] = lanes[lane+32'(used)];
      end
    end
  end

  // head update
  always_comb begin
    head_valid_nxt = head_valid_r;
    head_count_nxt = head_count_r;
    head_nxt       = head_r;
    o_offer_take   = 1'b0;
    o_fifo_pop     = 1'b0;
    if (!head_valid_r) begin
      o_offer_take = i_offer_valid;
      if (i_offer_valid && !finished) begin
        head_valid_nxt = 1'b1;
        head_count_nxt = left;
        head_nxt       = shifted;
      end
    end else if (finished) begin
      if (i_fifo_valid) begin
        o_fifo_pop     = 1'b1;
        head_count_nxt = i_fifo_count;
        head_nxt       = i_fifo_entries;
      end else if (i_offer_valid) begin
        o_offer_take   = 1'b1;
        head_count_nxt = i_offer_count;
        head_nxt       = i_offer_entries;
      end else begin
        head_valid_nxt = 1'b0;
      end
    end else if (used != '0) begin
      head_count_nxt = left;
      head_nxt       = shifted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_valid_r <= 1'b0;
      head_count_r <= '0;
    end else begin
      head_valid_r <= head_valid_nxt;
      head_count_r <= head_count_nxt;
    end
  end

  assign head_load = head_valid_nxt && (o_offer_take || o_fifo_pop || (used != '0));

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= head_nxt;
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
  assign o_holding = head_valid_r;
  assign o_busy    = load || take_token;

`ifndef SYNTHESIS
  a_offer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_offer_valid |-> (i_offer_count != '0) && (32'(i_offer_count) <= REG_LANES))
  else $error("offered group count %0d out of range", i_offer_count);

  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fifo_valid |-> (i_fifo_count != '0) && (32'(i_fifo_count) <= REG_LANES))
  else $error("regular group count %0d out of range", i_fifo_count);

  a_head_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r |-> (head_count_r != '0) && (32'(head_count_r) <= REG_LANES))
  else $error("head group count %0d out of range", head_count_r);

  // groups wait in the FIFO only behind the head
  a_fifo_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fifo_valid |-> head_valid_r)
  else $error("regular group in the FIFO without a head group");

  a_used_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) used <= remaining)
  else $error("%0d entries taken of %0d", used, remaining);
`endif

endmodule
