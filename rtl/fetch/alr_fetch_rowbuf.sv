module alr_fetch_rowbuf
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH       = 7680,
    localparam int unsigned RING_WORDS      = 2 * MAX_WIDTH / LINE_BYTES,
    localparam int unsigned BANK_LINE_WORDS = (RING_WORDS + BANKS - 1) / BANKS,
    localparam int unsigned BANK_WORDS      = ROW_LINES * BANK_LINE_WORDS,
    localparam int unsigned BANK_ADDR_W     = $clog2(BANK_WORDS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    output logic o_idle,
    output logic o_busy,

    // first position of every slot in a line
    input logic [ROW_SLOTS_MAX-1:0][POS_W-1:0] i_slot_pos,

    // writer
    input  logic                      i_wr_valid,
    output logic                      o_wr_ready,
    input  wr_beat_t                  i_wr_beat,
    output logic                      o_fill_valid,
    output logic     [ROW_SLOT_W-1:0] o_fill_slot,

    // readers in client order cd, fd, chroma
    input  logic         [CLIENTS-1:0]             i_rd_valid,
    output logic         [CLIENTS-1:0]             o_rd_ready,
    input  rowbuf_addr_t [CLIENTS-1:0]             i_rd_addr,
    output logic         [CLIENTS-1:0]             o_rd_data_valid,
    output logic         [CLIENTS-1:0][WORD_W-1:0] o_rd_data
);

  // requests
  logic [REQUESTERS-1:0]                  req_valid;
  logic [REQUESTERS-1:0][     LINE_W-1:0] req_line;
  logic [REQUESTERS-1:0][      POS_W-1:0] req_pos;
  logic [REQUESTERS-1:0][     BANK_W-1:0] req_bank;
  logic [REQUESTERS-1:0]                  req_take;

  // arbitration
  logic [     BANKS-1:0][ REQUESTERS-1:0] bank_req;
  logic [     BANKS-1:0][ REQUESTERS-1:0] bank_grant;
  logic [     BANKS-1:0][     BANK_W-1:0] prio_r;

  // address stage
  logic [REQUESTERS-1:0]                  s1_valid_r;
  logic [REQUESTERS-1:0][     LINE_W-1:0] s1_line_r;
  logic [REQUESTERS-1:0][      POS_W-1:0] s1_pos_r;
  logic [REQUESTERS-1:0][     BANK_W-1:0] s1_bank_r;
  logic [    WORD_W-1:0]                  s1_data_r;
  logic [    BYTE_W-1:0]                  s1_pad_from_r;
  logic                                   s1_row_end_r;
  logic [ROW_SLOT_W-1:0]                  s1_slot_r;

  // ram stage
  logic [REQUESTERS-1:0]                  s2_valid_r;
  logic [REQUESTERS-1:0][     BANK_W-1:0] s2_bank_r;
  logic [REQUESTERS-1:0][BANK_ADDR_W-1:0] s2_addr_r;
  logic [    WORD_W-1:0]                  s2_data_r;
  logic                                   s2_row_end_r;
  logic [ROW_SLOT_W-1:0]                  s2_slot_r;

  // read data stage
  logic [   CLIENTS-1:0]                  s3_valid_r;
  logic [   CLIENTS-1:0][     BANK_W-1:0] s3_bank_r;
  logic [   CLIENTS-1:0]                  out_valid_r;
  logic [   CLIENTS-1:0][     WORD_W-1:0] out_data_r;

  logic [     BANKS-1:0][ REQUESTERS-1:0] bank_sel;
  logic [     BANKS-1:0][     WORD_W-1:0] bank_rdata;
  logic [    WORD_W-1:0]                  padded;

  // requester lines and positions
  always_comb begin
    req_valid[REQ_WRITE] = i_wr_valid && i_rst_n;
    req_line[REQ_WRITE]  = i_wr_beat.line;
    req_pos[REQ_WRITE]   = i_wr_beat.pos;
    for (int c = 0; c < CLIENTS; c++) begin
      req_valid[c+1] = i_rd_valid[c] && i_rst_n;
      req_pos[c+1]   = i_slot_pos[i_rd_addr[c].row_slot] + POS_W'(i_rd_addr[c].mb_x);
      if (c == CLIENT_CHROMA) begin
        req_line[c+1] = LINE_W'(LUMA_LINES) + LINE_W'(i_rd_addr[c].line[2:0]);
      end else begin
        req_line[c+1] = LINE_W'(i_rd_addr[c].line);
      end
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      req_bank[r] = req_line[r][BANK_W-1:0] + req_pos[r][BANK_W-1:0];
    end
  end

  // round robin per bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic              found;
      logic [BANK_W-1:0] index;
      found         = 1'b0;
      bank_grant[b] = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        bank_req[b][r] = req_valid[r] && (req_bank[r] == BANK_W'(b));
      end
      for (int k = 0; k < REQUESTERS; k++) begin
        index = prio_r[b] + BANK_W'(k);
        if (!found && bank_req[b][index]) begin
          bank_grant[b][index] = 1'b1;
          found                = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int r = 0; r < REQUESTERS; r++) begin
          if (bank_grant[b][r]) begin
            prio_r[b] <= BANK_W'(r + 1);
          end
        end
      end
    end
  end

  always_comb begin
    req_take = '0;
    for (int b = 0; b < BANKS; b++) begin
      req_take = req_take | bank_grant[b];
    end
  end

  assign o_wr_ready = req_take[REQ_WRITE];
  assign o_rd_ready = req_take[REQUESTERS-1:1];

  // address stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= '0;
    end else begin
      s1_valid_r <= req_take;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REQUESTERS; r++) begin
      if (req_take[r]) begin
        s1_line_r[r] <= req_line[r];
        s1_pos_r[r]  <= req_pos[r];
        s1_bank_r[r] <= req_bank[r];
      end
    end
    if (req_take[REQ_WRITE]) begin
      s1_data_r     <= i_wr_beat.data;
      s1_pad_from_r <= i_wr_beat.pad_from;
      s1_row_end_r  <= i_wr_beat.row_end;
      s1_slot_r     <= i_wr_beat.slot;
    end
  end

  // right edge padding
  always_comb begin
    logic [PIX_W-1:0] last_byte;
    logic [PIX_W-1:0] prev_byte;
    last_byte = '0;
    prev_byte = '0;
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (BYTE_W'(i + 1) == s1_pad_from_r) begin
        last_byte = s1_data_r[i*PIX_W+:PIX_W];
      end
      if (BYTE_W'(i + 2) == s1_pad_from_r) begin
        prev_byte = s1_data_r[i*PIX_W+:PIX_W];
      end
    end
    padded = s1_data_r;
    for (int i = 0; i < LINE_BYTES; i++) begin
      if ((s1_pad_from_r != '0) && (BYTE_W'(i) >= s1_pad_from_r)) begin
        // chroma repeats the last Cb,Cr pair, luma the last byte
        if (s1_line_r[REQ_WRITE][LINE_W-1] && ((i & 1) == 0)) begin
          padded[i*PIX_W+:PIX_W] = prev_byte;
        end else begin
          padded[i*PIX_W+:PIX_W] = last_byte;
        end
      end
    end
  end

  // ram stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_valid_r <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REQUESTERS; r++) begin
      if (s1_valid_r[r]) begin
        s2_bank_r[r] <= s1_bank_r[r];
        s2_addr_r[r] <= BANK_ADDR_W'(s1_line_r[r]) * BANK_ADDR_W'(BANK_LINE_WORDS)
                      + BANK_ADDR_W'(s1_pos_r[r][POS_W-1:BANK_W]);
      end
    end
    if (s1_valid_r[REQ_WRITE]) begin
      s2_data_r    <= padded;
      s2_row_end_r <= s1_row_end_r;
      s2_slot_r    <= s1_slot_r;
    end
  end

  assign o_fill_valid = s2_valid_r[REQ_WRITE] && s2_row_end_r;
  assign o_fill_slot  = s2_slot_r;

  // banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                   en;
    logic [BANK_ADDR_W-1:0] addr;

    always_comb begin
      addr = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        bank_sel[b][r] = s2_valid_r[r] && (s2_bank_r[r] == BANK_W'(b));
        if (bank_sel[b][r]) begin
          addr = addr | s2_addr_r[r];
        end
      end
      // no bank access in reset, because the stage valids are random until its first edge
      en = |bank_sel[b] && i_rst_n;
    end

    alr_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (en),
        .i_we   (bank_sel[b][REQ_WRITE]),
        .i_addr (addr),
        .i_wdata(s2_data_r),
        .o_rdata(bank_rdata[b])
    );
  end

  // read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s3_valid_r  <= '0;
      out_valid_r <= '0;
    end else begin
      s3_valid_r  <= s2_valid_r[REQUESTERS-1:1];
      out_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (s2_valid_r[c+1]) begin
        s3_bank_r[c] <= s2_bank_r[c+1];
      end
      if (s3_valid_r[c]) begin
        out_data_r[c] <= bank_rdata[s3_bank_r[c]];
      end
    end
  end

  assign o_rd_data_valid = out_valid_r;
  assign o_rd_data = out_data_r;

  // status
  assign o_idle = (s1_valid_r == '0) && (s2_valid_r == '0) && (s3_valid_r == '0)
               && (out_valid_r == '0);
  assign o_busy = !o_idle || i_wr_valid || (i_rd_valid != '0) || i_flush;

`ifndef SYNTHESIS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_sel[b]))
    else $error("two accesses to bank %0d in one cycle", b);

    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_grant[b]))
    else $error("two grants for bank %0d", b);
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_req_checks
    a_position_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid[r] |-> (32'(req_pos[r]) < RING_WORDS) && (32'(req_line[r]) < ROW_LINES))
    else $error("requester %0d outside the row buffer", r);
  end

  a_pad_even_chroma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r[REQ_WRITE] && s1_line_r[REQ_WRITE][LINE_W-1] |-> !s1_pad_from_r[0])
  else $error("odd chroma pad position");
`endif

endmodule
