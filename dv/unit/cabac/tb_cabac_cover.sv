module tb_cabac_cover
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_desc_valid,
    input logic  i_desc_pop,
    input desc_t i_desc
);

  logic        carry;
  int unsigned run;

  // a resolved lead bit and the outstanding run behind it
  covergroup cg_cabac_carry;
    cp_carry: coverpoint carry {bins zero = {1'b0}; bins carry = {1'b1};}
    cp_run: coverpoint run {
      bins none = {0};
      bins one = {1};
      bins short_run = {[2 : 7]};
      bins medium_run = {[8 : 31]};
      bins long_run = {[32 : 255]};
      bins very_long_run = {[256 : $]};
    }
    x_carry_run: cross cp_carry, cp_run;
  endgroup

  cg_cabac_carry carry_cover = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_desc_valid && i_desc_pop && i_desc.kind == DESC_BITS && i_desc.lead_valid) begin
      carry = i_desc.lead_bit;
      run   = int'(i_desc.run_length);
      carry_cover.sample();
    end
  end

endmodule

bind alr_cabac_pack tb_cabac_cover u_cabac_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_desc_valid(i_desc_valid),
    .i_desc_pop  (o_desc_pop),
    .i_desc      (i_desc)
);

// Fill of the output hold. The pointers carry one bit above the RAM address, so their
// difference is WORDS exactly when every word is in use.
module tb_cabac_hold_cover #(
    parameter int unsigned WORDS = 2048
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic [$clog2(WORDS):0] i_write_addr,
    input logic [$clog2(WORDS):0] i_commit_addr,
    input logic [$clog2(WORDS):0] i_read_addr
);

  localparam int unsigned POINTER_W = $clog2(WORDS) + 1;

  logic        [POINTER_W-1:0] used;
  logic        [POINTER_W-1:0] committed;
  logic                        full;
  logic                        full_committed;
  logic                        full_open;
  logic                        full_committed_r = 1'b0;
  logic                        full_open_r = 1'b0;
  int unsigned                 most_used = 0;
  int unsigned                 full_committed_count = 0;
  int unsigned                 full_open_count = 0;

  assign used           = i_write_addr - i_read_addr;
  assign committed      = i_commit_addr - i_read_addr;
  assign full           = used == POINTER_W'(WORDS);
  assign full_committed = full && (i_commit_addr == i_write_addr);
  assign full_open      = full && (i_commit_addr != i_write_addr);

  // entries into each state, seen on the hold's own gated clock
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      full_committed_r <= 1'b0;
      full_open_r      <= 1'b0;
    end else begin
      if (32'(used) > most_used) most_used = 32'(used);
      if (full_committed && !full_committed_r) full_committed_count++;
      if (full_open && !full_open_r) full_open_count++;
      full_committed_r <= full_committed;
      full_open_r      <= full_open;
    end
  end

  c_hold_full_committed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) full_committed);

  c_hold_full_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) full_open);

endmodule

bind alr_cabac_hold tb_cabac_hold_cover #(
    .WORDS(WORDS)
) u_hold_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_write_addr (write_addr_r),
    .i_commit_addr(commit_addr_r),
    .i_read_addr  (read_addr_r)
);

// steps of the regular front's head register
module tb_cabac_front_cover
  import alr_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_flush,
    input logic                             i_head_valid,
    input logic                             i_offer_valid,
    input logic                             i_offer_take,
    input logic                             i_fifo_valid,
    input logic                             i_fifo_pop,
    input logic                             i_fifo_full,
    input int unsigned                      i_fifo_count,
    input logic                             i_bin_valid,
    input logic                             i_bin_ready,
    input logic        [REG_LANE_CNT_W-1:0] i_used,
    input logic                             i_finished,
    input logic                             i_take_token
);

  logic        offer_finished;
  logic        offer_kept_part;
  logic        offer_kept_whole;
  logic        head_fifo_load;
  logic        head_offer_load;
  logic        head_emptied;
  logic        head_shifted;
  logic        token_head;
  logic        token_offer;
  logic        fifo_full;
  logic        fifo_full_r = 1'b0;
  int unsigned offer_finished_count = 0;
  int unsigned offer_kept_part_count = 0;
  int unsigned offer_kept_whole_count = 0;
  int unsigned head_fifo_load_count = 0;
  int unsigned head_offer_load_count = 0;
  int unsigned head_emptied_count = 0;
  int unsigned head_shifted_count = 0;
  int unsigned token_head_count = 0;
  int unsigned token_offer_count = 0;
  int unsigned fifo_full_count = 0;
  int unsigned most_queued = 0;

  // offered group with the head empty
  assign offer_finished   = !i_head_valid && i_offer_take && i_finished;
  assign offer_kept_part  = !i_head_valid && i_offer_take && (i_used != '0) && !i_finished;
  assign offer_kept_whole = !i_head_valid && i_offer_take && i_bin_valid && !i_bin_ready;

  // head group
  assign head_fifo_load   = i_head_valid && i_finished && i_fifo_pop;
  assign head_offer_load  = i_head_valid && i_finished && !i_fifo_valid && i_offer_take;
  assign head_emptied     = i_head_valid && i_finished && !i_fifo_valid && !i_offer_valid;
  assign head_shifted     = i_head_valid && !i_finished && (i_used != '0);

  // tokens from lane 0
  assign token_head       = i_head_valid && i_take_token;
  assign token_offer      = !i_head_valid && i_take_token;

  assign fifo_full        = i_head_valid && i_fifo_full;

  // cycles of each step, and entries into a full FIFO
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fifo_full_r <= 1'b0;
    end else begin
      if (offer_finished) offer_finished_count++;
      if (offer_kept_part) offer_kept_part_count++;
      if (offer_kept_whole) offer_kept_whole_count++;
      if (head_fifo_load) head_fifo_load_count++;
      if (head_offer_load) head_offer_load_count++;
      if (head_emptied) head_emptied_count++;
      if (head_shifted) head_shifted_count++;
      if (token_head) token_head_count++;
      if (token_offer) token_offer_count++;
      if (fifo_full && !fifo_full_r) fifo_full_count++;
      if (i_fifo_count > most_queued) most_queued = i_fifo_count;
      fifo_full_r <= fifo_full;
    end
  end

  c_offer_finished :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) offer_finished);

  c_offer_kept_part :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) offer_kept_part);

  c_offer_kept_whole :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) offer_kept_whole);

  c_head_fifo_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) head_fifo_load);

  c_head_offer_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) head_offer_load);

  c_head_emptied :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) head_emptied);

  c_head_shifted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) head_shifted);

  c_token_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) token_head);

  c_token_offer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) token_offer);

  c_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fifo_full);

endmodule

// The regular FIFO sits beside the front, so its fill is read upward from the coder.
bind alr_cabac_front tb_cabac_front_cover u_front_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_head_valid (head_valid_r),
    .i_offer_valid(i_offer_valid),
    .i_offer_take (o_offer_take),
    .i_fifo_valid (i_fifo_valid),
    .i_fifo_pop   (o_fifo_pop),
    .i_fifo_full  (!alr_cabac.reg_fifo_ready),
    .i_fifo_count (32'(alr_cabac.reg_fifo_count)),
    .i_bin_valid  (o_bin_valid),
    .i_bin_ready  (i_bin_ready),
    .i_used       (used),
    .i_finished   (finished),
    .i_take_token (take_token)
);
