module tb_nal_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_issue,
    input logic i_wrap,
    input logic i_waiting,
    input logic i_padding,
    input logic i_pad_word,
    input logic i_pad_done
);

  typedef enum int unsigned {
    RING_LINEAR,
    RING_WRAP,
    RING_FULL,
    RING_FULL_ABORT,
    RING_FULL_RESET,
    PAD_ABORT
  } ring_event_e;

  ring_event_e ring_event;
  int unsigned words;
  int unsigned words_r;
  logic        rst_n_r;
  logic        waiting_r;

  // ring writes, a full ring and what ends it
  covergroup cg_nal_ring;
    cp_event: coverpoint ring_event {
      bins linear = {RING_LINEAR};
      bins wrap = {RING_WRAP};
      bins full = {RING_FULL};
      bins full_abort = {RING_FULL_ABORT};
      bins full_reset = {RING_FULL_RESET};
      bins padding_abort = {PAD_ABORT};
    }
  endgroup

  // cabac_zero_word padding per frame
  covergroup cg_nal_padding;
    cp_words: coverpoint words {
      bins none = {0}; bins one = {1}; bins few = {[2 : 15]}; bins many = {[16 : $]};
    }
  endgroup

  cg_nal_ring    ring_cover = new();
  cg_nal_padding padding_cover = new();

  always @(posedge i_clk) begin
    if (rst_n_r && !i_rst_n && waiting_r) begin
      ring_event = RING_FULL_RESET;
      ring_cover.sample();
    end else if (i_rst_n) begin
      if (i_issue) begin
        ring_event = i_wrap ? RING_WRAP : RING_LINEAR;
        ring_cover.sample();
      end
      if (i_waiting && !waiting_r) begin
        ring_event = RING_FULL;
        ring_cover.sample();
      end
      if (i_flush && i_waiting) begin
        ring_event = RING_FULL_ABORT;
        ring_cover.sample();
      end
      if (i_flush && i_padding) begin
        ring_event = PAD_ABORT;
        ring_cover.sample();
      end
      if (i_pad_done) begin
        words = words_r;
        padding_cover.sample();
      end
    end
    rst_n_r   <= i_rst_n;
    waiting_r <= i_rst_n && i_waiting;
    if (!i_rst_n || i_flush || i_pad_done) begin
      words_r <= 0;
    end else if (i_pad_word) begin
      words_r <= words_r + 1;
    end
  end

endmodule

bind alr_nal tb_nal_cover u_nal_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_flush   (i_flush),
    .i_issue   (u_axi.issue),
    .i_wrap    (u_axi.i_chunk.end_offset <= u_axi.issue_offset_r),
    .i_waiting (u_axi.i_chunk_valid && !u_axi.free_ok && (u_axi.hold_r == '0)),
    .i_padding ((state_r == ST_PAD_SUM) || (state_r == ST_PAD_EXCESS) || (state_r == ST_PAD)),
    .i_pad_word((state_r == ST_PAD) && ($signed(excess_r) > 0) && escape_ready && word_half_r),
    .i_pad_done((state_r == ST_PAD) && ($signed(excess_r) <= 0))
);
