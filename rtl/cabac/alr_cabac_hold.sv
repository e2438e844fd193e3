module alr_cabac_hold
  import alr_pkg::*;
#(
    parameter int unsigned WORDS          = 2048,
    parameter int unsigned OUT_FIFO_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic i_commit,
    input logic i_drop,

    input  logic      i_item_valid,
    output logic      o_item_ready,
    input  out_item_t i_item,

    output logic      o_out_valid,
    input  logic      i_out_ready,
    output out_item_t o_out_item,

    output logic o_idle,
    output logic o_busy
);

  localparam int unsigned HOLD_ADDR_W = $clog2(WORDS);
  localparam int unsigned POINTER_W = HOLD_ADDR_W + 1;
  localparam int unsigned BANK_WORDS = WORDS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned HELD_W = $clog2(WORDS + 1);
  localparam int unsigned HOLD_WORD_W = 2 + OUT_BYTES * 8;
  localparam int unsigned OUT_ADDR_W = $clog2(OUT_FIFO_DEPTH);
  localparam int unsigned OUT_POINTER_W = OUT_ADDR_W + 1;
  localparam int unsigned SIDE_DEPTH = 4;
  localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);

  // commits whose mark has not left the packer
  localparam int unsigned AHEAD_W = 6;

  logic        [      AHEAD_W-1:0]                  ahead_r;
  logic        [       HELD_W-1:0]                  held_r;
  logic        [    POINTER_W-1:0]                  write_addr_r;
  logic        [    POINTER_W-1:0]                  commit_addr_r;
  logic        [    POINTER_W-1:0]                  read_addr_r;
  logic        [    POINTER_W-1:0]                  uncommitted;
  logic                                             read_pending_r;
  logic                                             read_bank_r;
  slice_info_t                                      held_slice_r;
  logic        [    MB_ADDR_W-1:0]                  held_mb_r;

  logic                                             open;
  logic                                             ram_empty;
  logic                                             conflict;
  logic                                             take;
  logic                                             write;
  logic                                             side_push;
  logic                                             settled;
  logic                                             pass;
  logic                                             read;
  logic                                             mark;
  logic        [              1:0]                  bank_en;
  logic        [              1:0]                  bank_we;
  logic        [              1:0][BANK_ADDR_W-1:0] bank_addr;
  logic        [  HOLD_WORD_W-1:0]                  write_word;
  logic        [              1:0][HOLD_WORD_W-1:0] bank_rdata;
  logic        [  HOLD_WORD_W-1:0]                  read_word;
  logic                                             side_ready;
  logic                                             side_valid;
  logic                                             side_pop;
  out_item_t                                        side_item;
  logic        [ SIDE_COUNT_W-1:0]                  side_count;
  out_item_t                                        fifo_r         [OUT_FIFO_DEPTH];
  logic        [OUT_POINTER_W-1:0]                  fifo_write_r;
  logic        [OUT_POINTER_W-1:0]                  fifo_commit_r;
  logic        [OUT_POINTER_W-1:0]                  fifo_read_r;
  logic        [OUT_POINTER_W-1:0]                  fifo_count;
  logic                                             fifo_full;
  logic                                             fifo_open;
  logic                                             stage;
  logic                                             spill;
  logic                                             fifo_push;
  logic                                             fifo_pop;
  out_item_t                                        fifo_item;
  logic                                             fifo_valid;
  out_item_t                                        fifo_head;

  // The output FIFO is registers with a commit pointer of its own. While the RAM is empty every
  // item enters the FIFO, and data of a macroblock without a verdict waits there behind the
  // commit pointer, so that it is offered to alr_nal in the cycle after the verdict without a RAM
  // read. Items go to the RAM while the RAM holds anything, and while the FIFO is full and holds
  // data without a verdict, because the rest of that macroblock must still be taken for its
  // verdict to come. Entries in front of the commit address may be read. A mark or slice item in
  // the RAM is a flag word, and the item itself waits in the side FIFO. The RAM is two banks by
  // address parity, so a read and a write meet on one bank only when their parities agree, and
  // the write then waits one cycle. The ready depends on registers only, because the packer forms
  // its item from it.
  assign open = ahead_r == '0;
  assign ram_empty = (held_r == '0) && !read_pending_r;
  assign fifo_count = fifo_write_r - fifo_read_r;
  assign fifo_full = fifo_count == OUT_POINTER_W'(OUT_FIFO_DEPTH);
  assign fifo_open = fifo_write_r != fifo_commit_r;
  assign fifo_valid = fifo_read_r != fifo_commit_r;
  assign read      = (read_addr_r != commit_addr_r)
      && (32'(fifo_count) + 32'(read_pending_r) < OUT_FIFO_DEPTH);
  assign conflict = read && (read_addr_r[0] == write_addr_r[0]);
  assign stage = ram_empty && !fifo_full;
  assign spill = !ram_empty || fifo_open;

  // a full RAM can only hold committed data in front, which leaves once alr_nal takes it
  assign o_item_ready = stage || (spill && !conflict && side_ready && (32'(held_r) < WORDS));

  // An item taken into an empty FIFO, or a word read while the FIFO is empty, is offered to
  // alr_nal in the same cycle. Data in its commit cycle is committed as it enters the FIFO but
  // not offered, because the commit comes late from the limit compare of the emit stage.
  assign take = i_item_valid && o_item_ready;
  assign settled = !open || (i_item.kind != OUT_DATA);
  assign pass = ((take && stage && settled) || read_pending_r) && (fifo_count == '0);
  assign write = take && !stage;
  assign side_push = write && (i_item.kind != OUT_DATA);
  assign mark = take && (i_item.kind == OUT_MB_MARK);

  // banks
  assign write_word = {i_item.kind != OUT_DATA, i_item.count == 2'd2, i_item.data};

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_en[bank]   = 1'b0;
      bank_we[bank]   = 1'b0;
      bank_addr[bank] = '0;
      if (read && (read_addr_r[0] == 1'(bank))) begin
        bank_en[bank]   = 1'b1;
        bank_addr[bank] = BANK_ADDR_W'(read_addr_r[HOLD_ADDR_W-1:1]);
      end else if (write && (write_addr_r[0] == 1'(bank))) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = BANK_ADDR_W'(write_addr_r[HOLD_ADDR_W-1:1]);
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    alr_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(HOLD_WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(write_word),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign read_word = bank_rdata[read_bank_r];

  alr_fifo #(
      .WIDTH($bits(out_item_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(side_push),
      .o_ready(side_ready),
      .i_data (i_item),
      .o_valid(side_valid),
      .i_ready(side_pop),
      .o_data (side_item),
      .o_count(side_count)
  );

  // The pointers carry one bit above the RAM address, so that a RAM full of committed or of
  // uncommitted words is told from an empty one. The difference wraps at twice the RAM size, so
  // it is formed at pointer width before it is widened.
  assign uncommitted = write_addr_r - commit_addr_r;

  // Everything written while the packer's macroblock is committed is committed at once, and a
  // commit or a slice item commits everything written before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ahead_r        <= '0;
      held_r         <= '0;
      write_addr_r   <= '0;
      commit_addr_r  <= '0;
      read_addr_r    <= '0;
      read_pending_r <= 1'b0;
    end else begin
      ahead_r        <= ahead_r + AHEAD_W'(i_commit) - AHEAD_W'(mark);
      read_pending_r <= read;
      if (i_drop) begin
        held_r       <= held_r - HELD_W'(read) - HELD_W'(uncommitted);
        write_addr_r <= commit_addr_r;
      end else begin
        held_r <= held_r + HELD_W'(write) - HELD_W'(read);
        if (write) begin
          write_addr_r <= write_addr_r + 1'b1;
        end
        if (i_commit || !open || side_push) begin
          commit_addr_r <= write_addr_r + POINTER_W'(write);
        end
      end
      if (read) begin
        read_addr_r <= read_addr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      read_bank_r <= read_addr_r[0];
    end
    if (write && (i_item.kind == OUT_DATA)) begin
      held_slice_r <= i_item.slice;
      held_mb_r    <= i_item.mb_addr;
    end
  end

  assign side_pop = read_pending_r && read_word[HOLD_WORD_W-1];

  always_comb begin
    fifo_item = i_item;
    fifo_push = take && stage;
    if (read_pending_r) begin
      fifo_push = 1'b1;
      if (read_word[HOLD_WORD_W-1]) begin
        fifo_item = side_item;
      end else begin
        fifo_item         = '0;
        fifo_item.kind    = OUT_DATA;
        fifo_item.count   = read_word[HOLD_WORD_W-2] ? 2'd2 : 2'd1;
        fifo_item.data    = read_word[HOLD_WORD_W-3:0];
        fifo_item.slice   = held_slice_r;
        fifo_item.mb_addr = held_mb_r;
      end
    end
    if (pass && i_out_ready) begin
      fifo_push = 1'b0;
    end
  end

  assign fifo_pop    = fifo_valid && i_out_ready;
  assign fifo_head   = fifo_r[fifo_read_r[OUT_ADDR_W-1:0]];
  assign o_out_valid = fifo_valid || pass;
  assign o_out_item  = fifo_valid ? fifo_head : fifo_item;

  // A word read from the RAM is committed, and so is everything in the FIFO in front of it. An
  // abort drops the FIFO entries behind its commit pointer along with the RAM words.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fifo_write_r  <= '0;
      fifo_commit_r <= '0;
      fifo_read_r   <= '0;
    end else begin
      if (i_drop) begin
        fifo_write_r  <= fifo_commit_r + OUT_POINTER_W'(fifo_push);
        fifo_commit_r <= fifo_commit_r + OUT_POINTER_W'(fifo_push);
      end else begin
        fifo_write_r <= fifo_write_r + OUT_POINTER_W'(fifo_push);
        if (i_commit || !open || read_pending_r || (take && (i_item.kind != OUT_DATA))) begin
          fifo_commit_r <= fifo_write_r + OUT_POINTER_W'(fifo_push);
        end
      end
      if (fifo_pop) begin
        fifo_read_r <= fifo_read_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[fifo_write_r[OUT_ADDR_W-1:0]] <= fifo_item;
    end
  end

  assign o_idle = ram_empty && (side_count == '0) && (fifo_count == '0);
  // a commit cycle is clocked by the emit stage, which makes the verdict, and a pass by the take
  assign o_busy = read || read_pending_r || fifo_pop || i_drop;

`ifndef SYNTHESIS
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (POINTER_W'(write_addr_r - read_addr_r) == POINTER_W'(held_r))
    && (POINTER_W'(commit_addr_r - read_addr_r) <= POINTER_W'(held_r)))
  else $error("hold pointers disagree with the held count");

  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) write |-> 32'(held_r) < WORDS)
  else $error("output hold overflow");

  a_fifo_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (32'(fifo_count) <= OUT_FIFO_DEPTH)
    && (OUT_POINTER_W'(fifo_commit_r - fifo_read_r) <= fifo_count))
  else $error("hold output fifo pointers out of order");

  a_no_uncommitted_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pass && !read_pending_r |-> settled)
  else $error("data of an uncommitted macroblock passed the hold");

  a_open_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fifo_open |-> open)
  else $error("hold output fifo holds data without a verdict behind a commit");

  a_read_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (read_addr_r != commit_addr_r) || read_pending_r |-> !fifo_open)
  else $error("committed word read behind data without a verdict");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fifo_push |-> !fifo_full)
  else $error("hold output fifo overrun");

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(take && stage && read_pending_r))
  else $error("two items pushed into the output fifo at once");

  a_pass_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pass && !i_out_ready |-> fifo_push)
  else $error("item passed to the output lost while stalled");

  a_side_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) side_pop |-> side_valid)
  else $error("flag word without its item in the side fifo");

  a_mark_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) mark |-> !open)
  else $error("mark of a macroblock without a commit verdict");

  a_ahead_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(&ahead_r))
  else $error("commit count ahead of the marks at its limit");

  a_drop_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_drop |-> open && !i_item_valid)
  else $error("held data dropped after its commit");
`endif

endmodule
