module alr_nbr_side
  import alr_pkg::*;
#(
    parameter  int unsigned READERS = 1,
    parameter  int unsigned WIDTH   = WORD_W,
    parameter  int unsigned COLUMNS = 480,
    localparam int unsigned PORTS   = READERS + 1,
    localparam int unsigned PORT_W  = $clog2(PORTS),
    localparam int unsigned COL_W   = $clog2(COLUMNS)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    output logic                      o_idle,
    output logic                      o_busy,
    input  logic        [READERS-1:0] i_rd_valid,
    output logic        [READERS-1:0] o_rd_ready,
    input  nbr_rd_req_t [READERS-1:0] i_rd_req,
    output logic        [READERS-1:0] o_rd_data_valid,
    output logic        [  WIDTH-1:0] o_rd_data,
    input  logic                      i_wr_valid,
    output logic                      o_wr_ready,
    input  nbr_wr_req_t               i_wr_req,
    input  logic        [  WIDTH-1:0] i_wr_data
);

  localparam int unsigned WRITER = READERS;

  // commit scoreboard
  logic [FRAME_SEQ_W-1:0] seq_r;
  logic [  MB_ADDR_W-1:0] count_r;

  // arbitration
  logic [      PORTS-1:0] eligible;
  logic [      PORTS-1:0] grant;
  logic [     PORT_W-1:0] last_r;
  logic [     PORT_W-1:0] last_nxt;
  logic                   open;

  // read pipeline
  logic [    READERS-1:0] issued_r;
  logic [    READERS-1:0] data_valid_r;
  logic [      WIDTH-1:0] data_r;

  // ram port
  logic                   ram_en;
  logic                   ram_we;
  logic [      COL_W-1:0] ram_addr;
  logic [      WIDTH-1:0] ram_rdata;

  logic                   wr_fire;
  logic [    READERS-1:0] rd_fire;

  assign open = i_rst_n && !i_flush;

  always_comb begin
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      eligible[reader] = i_rd_valid[reader] && (i_rd_req[reader].need_seq == seq_r)
                         && (count_r > i_rd_req[reader].need_addr);
    end
    eligible[WRITER] = i_wr_valid;
  end

  // round robin, starting after the last grant
  always_comb begin
    int unsigned candidate;
    candidate = 0;
    grant     = '0;
    last_nxt  = last_r;
    if (open) begin
      for (int unsigned offset = 1; offset <= PORTS; offset++) begin
        candidate = 32'(last_r) + offset;
        if (candidate >= PORTS) begin
          candidate = candidate - PORTS;
        end
        if (eligible[candidate] && (grant == '0)) begin
          grant[candidate] = 1'b1;
          last_nxt         = PORT_W'(candidate);
        end
      end
    end
  end

  assign o_rd_ready = grant[READERS-1:0];
  assign o_wr_ready = grant[WRITER];
  assign rd_fire    = grant[READERS-1:0];
  assign wr_fire    = grant[WRITER];

  always_comb begin
    ram_addr = COL_W'(i_wr_req.col);
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      if (grant[reader]) begin
        ram_addr = COL_W'(i_rd_req[reader].col);
      end
    end
  end

  assign ram_en = (grant != '0);
  assign ram_we = wr_fire;

  alr_ram_sp #(
      .WORDS(COLUMNS),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(i_wr_data),
      .o_rdata(ram_rdata)
  );

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seq_r        <= '0;
      count_r      <= '0;
      last_r       <= PORT_W'(WRITER);
      issued_r     <= '0;
      data_valid_r <= '0;
    end else begin
      last_r       <= last_nxt;
      issued_r     <= rd_fire;
      data_valid_r <= issued_r;
      if (wr_fire) begin
        if (i_wr_req.last_in_frame) begin
          seq_r   <= seq_r + 1'b1;
          count_r <= '0;
        end else begin
          count_r <= count_r + 1'b1;
        end
      end
    end
  end

  // read data
  always_ff @(posedge i_clk) begin
    if (issued_r != '0) begin
      data_r <= ram_rdata;
    end
  end

  assign o_rd_data_valid = data_valid_r;
  assign o_rd_data       = data_r;

  // a read that waits for its commit needs no clock, the commit itself wakes the unit
  assign o_busy          = (grant != '0) || (issued_r != '0) || (data_valid_r != '0);
  assign o_idle          = (issued_r == '0) && (data_valid_r == '0);

`ifndef SYNTHESIS
  logic [FRAME_SEQ_W+MB_ADDR_W-1:0]      tag_r  [COLUMNS];
  logic [              READERS-1:0][1:0] wait_r;

  // last committed macroblock of every column
  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      tag_r[COL_W'(i_wr_req.col)] <= {i_wr_req.seq, i_wr_req.addr};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      if (!i_rst_n || i_flush || !eligible[reader] || grant[reader]) begin
        wait_r[reader] <= '0;
      end else begin
        wait_r[reader] <= wait_r[reader] + 1'b1;
      end
    end
  end

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("two grants on one ram");

  a_commit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire |-> (i_wr_req.seq == seq_r) && (i_wr_req.addr == count_r))
  else
    $error(
        "commit out of order: seq %0d addr %0d, expected seq %0d addr %0d",
        i_wr_req.seq,
        i_wr_req.addr,
        seq_r,
        count_r
    );

  a_wr_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> 32'(i_wr_req.col) < COLUMNS)
  else $error("commit to column %0d beyond %0d", i_wr_req.col, COLUMNS);

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr_req
  ) && $stable(
      i_wr_data
  ))
  else $error("commit request changed while waiting");

  a_writer_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_wr_valid && !o_wr_ready |-> (rd_fire != '0))
  else $error("commit not served although the ram was free");

  for (genvar reader = 0; reader < READERS; reader++) begin : g_check
    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_rd_valid[reader] && !o_rd_ready[reader] |=> i_rd_valid[reader]
      && $stable(
        i_rd_req[reader]
    ))
    else $error("read request %0d changed while waiting", reader);

    a_rd_column :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_fire[reader] |-> 32'(i_rd_req[reader].col) < COLUMNS)
    else $error("read of column %0d beyond %0d", i_rd_req[reader].col, COLUMNS);

    // the column must still hold the line that was asked for
    a_rd_not_overwritten :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_fire[reader] |-> tag_r[COL_W'(i_rd_req[reader].col)]
      == {i_rd_req[reader].need_seq, i_rd_req[reader].need_addr})
    else
      $error(
          "read %0d of column %0d for seq %0d addr %0d finds seq %0d addr %0d",
          reader,
          i_rd_req[reader].col,
          i_rd_req[reader].need_seq,
          i_rd_req[reader].need_addr,
          tag_r[COL_W'(i_rd_req[reader].col)][MB_ADDR_W+:FRAME_SEQ_W],
          tag_r[COL_W'(i_rd_req[reader].col)][MB_ADDR_W-1:0]
      );

    a_rd_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r[reader]) < PORTS)
    else $error("committed read %0d waited beyond one round", reader);
  end
`endif

endmodule
