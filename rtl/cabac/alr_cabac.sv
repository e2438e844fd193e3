module alr_cabac
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
  import alr_cabac_pkg::*;
#(
    parameter int unsigned CONTEXTS        = CTX_COUNT,
    parameter int unsigned REG_FIFO_DEPTH  = 8,
    parameter int unsigned BYP_FIFO_DEPTH  = 8,
    parameter int unsigned DESC_FIFO_DEPTH = 16,
    parameter int unsigned HOLD_WORDS      = 2048
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    output logic o_idle,
    output logic o_busy,

    input  logic                            i_reg_valid,
    output logic                            o_reg_ready,
    input  logic       [REG_LANE_CNT_W-1:0] i_reg_count,
    input  reg_entry_t [     REG_LANES-1:0] i_reg_entries,

    input  logic                      i_byp_valid,
    output logic                      o_byp_ready,
    input  logic [BYP_LANE_CNT_W-1:0] i_byp_count,
    input  logic [     BYP_LANES-1:0] i_byp_bins,

    output logic      o_out_valid,
    input  logic      i_out_ready,
    output out_item_t o_out_item,

    output logic     o_bits_valid,
    output mb_bits_t o_bits,

    output logic o_verdict_valid,
    output logic o_verdict_pcm,
    output logic o_run_long
);

  localparam int unsigned REG_GROUP_W = REG_LANE_CNT_W + REG_LANES * $bits(reg_entry_t);
  localparam int unsigned BYP_GROUP_W = BYP_LANE_CNT_W + BYP_LANES;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_FIFO_DEPTH + 1);
  localparam int unsigned CODED_FIFO_DEPTH = 2;

  // input groups
  logic                                         reg_fifo_ready;
  logic                                         byp_fifo_ready;
  logic                                         reg_fifo_valid;
  logic                                         reg_fifo_push;
  logic        [            REG_LANE_CNT_W-1:0] reg_fifo_head_count;
  reg_entry_t  [                 REG_LANES-1:0] reg_fifo_head_entries;
  logic                                         reg_offer;
  logic                                         reg_take;
  logic                                         reg_pop;
  logic                                         reg_holding;
  logic                                         byp_head_valid;
  logic                                         byp_pop;
  logic        [            BYP_LANE_CNT_W-1:0] byp_head_count;
  logic        [                 BYP_LANES-1:0] byp_head_bins;
  logic        [    $clog2(REG_FIFO_DEPTH)-1:0] reg_fifo_count;
  logic        [  $clog2(BYP_FIFO_DEPTH+1)-1:0] byp_fifo_count;

  // stages 1 and 2
  logic                                         front_busy;
  logic                                         bin_valid;
  logic                                         bin_ready;
  logic        [            REG_LANE_CNT_W-1:0] bin_count;
  hpc_bin_t    [                     GROUP-1:0] lane_bins;
  logic                                         token_valid;
  logic                                         token_ready;
  seg_kind_e                                    token_kind;
  slice_info_t                                  token_slice;
  logic                                         hpc_idle;
  logic                                         hpc_busy;
  logic                                         init_ready;
  logic                                         result_valid;
  logic        [            REG_LANE_CNT_W-1:0] result_count;
  hpc_result_t [                     GROUP-1:0] results;

  // stage 3
  logic                                         coded_push;
  coded_t                                       coded_in;
  logic                                         coded_ready;
  logic                                         stored_valid;
  logic                                         stored_live;
  coded_t                                       stored_head;
  coded_t                                       direct;
  logic                                         head_taken_r;
  logic                                         coded_valid;
  logic                                         coded_pop;
  coded_t                                       coded_head;
  logic        [$clog2(CODED_FIFO_DEPTH+1)-1:0] coded_count;
  logic                                         credit_ok;
  logic                                         merge_idle;
  logic                                         merge_busy;
  logic                                         seg_valid;
  segment_t                                     seg;
  logic                                         chunk_valid;
  logic        [                   CHUNK_W-1:0] chunk;
  seg_info_t                                    info;
  logic        [                           2:0] low_in_flight;
  logic                                         desc_push;
  logic                                         desc_pending;
  desc_t                                        desc_in;
  logic                                         desc_ready;
  logic                                         desc_valid;
  logic                                         desc_pop;
  desc_t                                        desc_head;
  logic                                         desc_keep;
  logic                                         pack_desc_valid;
  desc_t                                        pack_desc;
  logic        [              DESC_COUNT_W-1:0] desc_count;
  logic                                         pack_busy;
  logic                                         item_push;
  out_item_t                                    item;
  logic                                         item_ready;
  logic                                         item_valid_r;
  out_item_t                                    item_r;
  logic                                         hold_ready;
  logic                                         hold_idle;
  logic                                         hold_busy;

  // macroblock abort
  logic                                         restore;
  logic        [                     LOW_W-1:0] restore_low;
  logic        [                     LOW_W-1:0] low_after;
  logic                                         recover_r;
  logic                                         settle;
  logic                                         blocked;
  logic                                         commit;
  logic                                         hold_commit;
  logic                                         pcm_open_r;
  logic                                         pcm_commit_r;
  logic                                         reinit;
  logic        [                     PIX_W-1:0] token_pcm;
  logic                                         token_pcm_last;
  logic                                         verdict_due;
  logic                                         bins_waited;
  logic                                         run_long;
  pcm_info_t                                    pcm_info;

  alr_fifo #(
      .WIDTH(REG_GROUP_W),
      .DEPTH(REG_FIFO_DEPTH - 1)
  ) u_reg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush || restore),
      .i_valid(reg_fifo_push),
      .o_ready(reg_fifo_ready),
      .i_data ({i_reg_count, i_reg_entries}),
      .o_valid(reg_fifo_valid),
      .i_ready(reg_pop),
      .o_data ({reg_fifo_head_count, reg_fifo_head_entries}),
      .o_count(reg_fifo_count)
  );

  // The front holds the group in use in its head register, which is one of the REG_FIFO_DEPTH
  // places. A group goes into the FIFO only while the front keeps another.
  assign reg_offer     = i_reg_valid && !blocked;
  assign reg_fifo_push = reg_offer && !reg_take;

  alr_fifo #(
      .WIDTH(BYP_GROUP_W),
      .DEPTH(BYP_FIFO_DEPTH)
  ) u_byp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush || restore),
      .i_valid(i_byp_valid && !blocked),
      .o_ready(byp_fifo_ready),
      .i_data ({i_byp_count, i_byp_bins}),
      .o_valid(byp_head_valid),
      .i_ready(byp_pop),
      .o_data ({byp_head_count, byp_head_bins}),
      .o_count(byp_fifo_count)
  );

  // Nothing is taken from the moment an abort is carried out until the packer has been
  // returned to the macroblock start.
  assign blocked     = restore || recover_r;
  assign o_reg_ready = reg_fifo_ready && !blocked;
  assign o_byp_ready = byp_fifo_ready && !blocked;

  alr_cabac_front u_front (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush || restore),
      .i_offer_valid   (reg_offer),
      .o_offer_take    (reg_take),
      .i_offer_count   (i_reg_count),
      .i_offer_entries (i_reg_entries),
      .i_fifo_valid    (reg_fifo_valid),
      .o_fifo_pop      (reg_pop),
      .i_fifo_count    (reg_fifo_head_count),
      .i_fifo_entries  (reg_fifo_head_entries),
      .o_token_pcm     (token_pcm),
      .o_token_pcm_last(token_pcm_last),
      .o_bin_valid     (bin_valid),
      .i_bin_ready     (bin_ready),
      .o_bin_count     (bin_count),
      .o_bins          (lane_bins),
      .o_bins_waited   (bins_waited),
      .o_token_valid   (token_valid),
      .i_token_ready   (token_ready),
      .o_token_kind    (token_kind),
      .o_token_slice   (token_slice),
      .o_holding       (reg_holding),
      .o_busy          (front_busy)
  );

  // a slice token waits until the range coder is empty, so it stays in bin order
  assign token_ready = hpc_idle && coded_ready;
  assign reinit      = token_valid && token_ready && (token_kind == SEG_PCM) && token_pcm_last;

  alr_cabac_hpc #(
      .CONTEXTS(CONTEXTS)
  ) u_hpc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .o_idle      (hpc_idle),
      .o_busy      (hpc_busy),
      .i_init_valid(token_valid && token_ready && (token_kind == SEG_START)),
      .o_init_ready(init_ready),
      .i_init_qp   (token_slice.slice_qp),
      .i_restore   (restore),
      .i_reinit    (reinit),
      .i_valid     (bin_valid),
      .o_ready     (bin_ready),
      .i_count     (bin_count),
      .i_bins      (lane_bins),
      .o_valid     (result_valid),
      .i_ready     (coded_ready),
      .o_count     (result_count),
      .o_results   (results)
  );

  always_comb begin
    direct         = '0;
    direct.kind    = SEG_BINS;
    direct.count   = result_count;
    direct.results = results;
  end

  always_comb begin
    coded_in   = direct;
    coded_push = result_valid;
    if (!result_valid) begin
      coded_in.count    = '0;
      coded_in.kind     = token_kind;
      coded_in.slice    = token_slice;
      coded_in.pcm      = token_pcm;
      coded_in.pcm_last = token_pcm_last;
      coded_push        = token_valid && token_ready;
    end
  end

  alr_fifo #(
      .WIDTH($bits(coded_t)),
      .DEPTH(CODED_FIFO_DEPTH)
  ) u_coded_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush || restore),
      .i_valid(coded_push),
      .o_ready(coded_ready),
      .i_data (coded_in),
      .o_valid(stored_valid),
      .i_ready(coded_pop || head_taken_r),
      .o_data (stored_head),
      .o_count(coded_count)
  );

  // A result goes straight to the merge while the FIFO holds nothing for it, and is stored as
  // well. When the merge finishes with it in that cycle, the stored copy is popped in the next
  // cycle, so that the late pop never reaches the write enables of the FIFO.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || restore) begin
      head_taken_r <= 1'b0;
    end else begin
      head_taken_r <= coded_pop && !stored_live;
    end
  end

  assign stored_live = stored_valid && !head_taken_r;
  assign coded_valid = stored_live || result_valid;
  assign coded_head = stored_live ? stored_head : direct;

  // Every segment in flight may leave one descriptor, so issue only with room for all of them.
  // The emit stage's descriptor is counted before its abort gate, because the gate comes late
  // from the final-bit compare. This only overcounts in the cycle of an abort.
  assign credit_ok = 32'(desc_count) + 32'(seg_valid) + 32'(low_in_flight) + 32'(desc_pending)
      < DESC_FIFO_DEPTH;

  alr_cabac_merge u_merge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush || restore),
      .i_coded_valid(coded_valid),
      .o_coded_pop  (coded_pop),
      .i_coded      (coded_head),
      .i_byp_valid  (byp_head_valid),
      .o_byp_pop    (byp_pop),
      .i_byp_count  (byp_head_count),
      .i_byp_bins   (byp_head_bins),
      .i_credit_ok  (credit_ok),
      .o_seg_valid  (seg_valid),
      .o_seg        (seg),
      .o_idle       (merge_idle),
      .o_busy       (merge_busy)
  );

  alr_cabac_low u_low (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_restore    (restore),
      .i_restore_low(restore_low),
      .i_seg_valid  (seg_valid),
      .i_seg        (seg),
      .o_chunk_valid(chunk_valid),
      .o_chunk      (chunk),
      .o_info       (info),
      .o_pcm        (pcm_info),
      .o_low        (low_after),
      .o_in_flight  (low_in_flight)
  );

  alr_cabac_emit u_emit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_chunk_valid  (chunk_valid),
      .i_chunk        (chunk),
      .i_info         (info),
      .i_pcm          (pcm_info),
      .i_low          (low_after),
      .o_desc_valid   (desc_push),
      .o_desc_pending (desc_pending),
      .o_desc         (desc_in),
      .o_bits_valid   (o_bits_valid),
      .o_bits         (o_bits),
      .o_verdict_valid(o_verdict_valid),
      .o_verdict_pcm  (o_verdict_pcm),
      .o_verdict_due  (verdict_due),
      .o_restore      (restore),
      .o_restore_low  (restore_low),
      .o_run_long     (run_long)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_run_long <= 1'b0;
    end else begin
      o_run_long <= run_long;
    end
  end

  assign commit = o_verdict_valid && !o_verdict_pcm;

  // After an abort the packer finishes the descriptors in front of it, whose data of the
  // aborted macroblock stays in the hold. Once the item register has also emptied into the
  // hold, the packer is returned to the macroblock start and the held data is dropped.
  assign settle = recover_r && !desc_valid && !pack_busy && !item_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      recover_r <= 1'b0;
    end else begin
      recover_r <= restore || (recover_r && !settle);
    end
  end

  // The I_PCM form that follows an abort is committed towards the hold as soon as the held data
  // is dropped, and its own verdict is not passed on. Its flush releases the outstanding run in
  // front of it, which has no bound and must not wait in the hold for the verdict.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pcm_open_r   <= 1'b0;
      pcm_commit_r <= 1'b0;
    end else begin
      pcm_open_r   <= restore || (pcm_open_r && !commit);
      pcm_commit_r <= settle;
    end
  end

  assign hold_commit = (commit && !pcm_open_r) || pcm_commit_r;

  alr_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_FIFO_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(desc_keep),
      .o_ready(desc_ready),
      .i_data (desc_in),
      .o_valid(desc_valid),
      .i_ready(desc_pop),
      .o_data (desc_head),
      .o_count(desc_count)
  );

  // An empty FIFO passes the emit stage's descriptor straight to the packer, and keeps it only
  // when the packer does not finish it in this cycle.
  assign pack_desc_valid = desc_valid || desc_push;
  assign pack_desc       = desc_valid ? desc_head : desc_in;
  assign desc_keep       = desc_push && (desc_valid || !desc_pop);

  alr_cabac_pack u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_restore   (settle),
      .i_desc_valid(pack_desc_valid),
      .o_desc_pop  (desc_pop),
      .i_desc      (pack_desc),
      .i_out_ready (item_ready),
      .o_out_valid (item_push),
      .o_out_item  (item),
      .o_busy      (pack_busy)
  );

  // Each packer item is registered in front of the hold, so that no path runs from the
  // descriptor FIFO through the packer into the enables of the hold RAM. The hold's ready comes
  // from registers only, which keeps one item per cycle without a second entry.
  assign item_ready = !item_valid_r || hold_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      item_valid_r <= 1'b0;
    end else if (item_ready) begin
      item_valid_r <= item_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_push && item_ready) begin
      item_r <= item;
    end
  end

  alr_cabac_hold #(
      .WORDS(HOLD_WORDS)
  ) u_hold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_commit    (hold_commit),
      .i_drop      (settle),
      .i_item_valid(item_valid_r),
      .o_item_ready(hold_ready),
      .i_item      (item_r),
      .o_out_valid (o_out_valid),
      .i_out_ready (i_out_ready),
      .o_out_item  (o_out_item),
      .o_idle      (hold_idle),
      .o_busy      (hold_busy)
  );

  assign o_idle = !reg_holding && (byp_fifo_count == '0) && hpc_idle
      && (coded_count == '0) && merge_idle && (low_in_flight == '0) && !desc_push && !desc_valid
      && !pack_busy && !item_valid_r && hold_idle && !o_bits_valid && !restore && !recover_r;

  // The clock runs only for a step that can be taken in this cycle. A verdict cycle is found
  // from the emit stage's registers, because the verdict itself comes late from the limit
  // compare. Work held up by alr_nal needs no clock until alr_nal takes an item, because every
  // stage after the merge has room.
  assign o_busy = (i_reg_valid && o_reg_ready) || (i_byp_valid && o_byp_ready) || front_busy
      || (hpc_busy && !(result_valid && !coded_ready)) || verdict_due || restore || settle
      || hold_busy || (item_valid_r && hold_ready)
      || merge_busy || (low_in_flight != '0) || (desc_valid && item_ready);

`ifndef SYNTHESIS
  a_reg_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_reg_valid && o_reg_ready |-> reg_fifo_push || reg_take)
  else $error("regular group neither written nor taken");

  a_reg_take_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    reg_take |-> (reg_fifo_count == '0) && !reg_pop)
  else $error("regular group taken past a FIFO that holds groups");

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) desc_push |-> desc_ready)
  else $error("descriptor fifo overrun");

  // an aborted macroblock may take back the group it offers
  a_reg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || o_verdict_pcm || blocked)
    i_reg_valid && !o_reg_ready |=> i_reg_valid && $stable(
      i_reg_count
  ) && $stable(
      i_reg_entries
  ))
  else $error("regular group changed while stalled");

  a_byp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || o_verdict_pcm || blocked)
    i_byp_valid && !o_byp_ready |=> i_byp_valid && $stable(
      i_byp_count
  ) && $stable(
      i_byp_bins
  ))
  else $error("bypass group changed while stalled");

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_item
  ))
  else $error("output item changed while stalled");

  // flags of the macroblocks whose end has passed the front and whose verdict is owed
  localparam int unsigned OWED_DEPTH = 32;
  logic        [OWED_DEPTH-1:0] owed_waited_r;
  logic        [OWED_DEPTH-1:0] owed_waited_nxt;
  int unsigned                  owed_count_r;
  int unsigned                  owed_kept;
  logic                         run_end;

  // alr_se marks the last entry of each macroblock whose verdict it awaits
  assign run_end = bin_valid && bin_ready && lane_bins[bin_count-1'b1].tag.mb_end;

  always_comb begin
    owed_waited_nxt = o_verdict_valid ? owed_waited_r >> 1 : owed_waited_r;
    owed_kept       = owed_count_r - ((o_verdict_valid && owed_count_r != 0) ? 1 : 0);
    if (run_end) begin
      owed_waited_nxt[owed_kept] = bins_waited;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || restore) begin
      owed_waited_r <= '0;
      owed_count_r  <= 0;
    end else begin
      owed_waited_r <= owed_waited_nxt;
      owed_count_r  <= owed_kept + (run_end ? 1 : 0);
    end
  end

  a_abort_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_verdict_valid && o_verdict_pcm |-> owed_count_r == 0 || owed_waited_r[0])
  else $error("abort of a macroblock whose verdict alr_se does not await");

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_valid && (o_out_item.kind == OUT_DATA) |-> o_out_item.count inside {2'd1, 2'd2})
  else $error("data item with %0d bytes", o_out_item.count);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !o_out_valid && !o_bits_valid)
  else $error("idle with output pending");

  a_init_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    token_valid && token_ready && (token_kind == SEG_START) |-> init_ready)
  else $error("slice start refused by the range coder");

  // a result offered straight to the merge is stored in the same cycle
  a_coded_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    coded_valid && !stored_live |-> coded_ready)
  else $error("result offered to the merge without room in the coded fifo");

  // the copy of a result taken straight is the only entry, and its segment keeps the clock on
  a_coded_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    head_taken_r |-> (coded_count == 1) && merge_busy)
  else $error("coded fifo copy of a taken result out of place");

  a_token_after_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    token_valid && token_ready |-> !result_valid)
  else $error("slice token taken while results are pending");
`endif

endmodule
