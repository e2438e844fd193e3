module tb_nbr;
  import alr_pkg::*;

  parameter int unsigned MAX_WIDTH = 7680;

  localparam int unsigned COLUMNS = MAX_WIDTH / LINE_BYTES;
  localparam int unsigned LUMA = 0;
  localparam int unsigned CHROMA = 1;
  localparam int unsigned READERS = 3;
  localparam int unsigned FRAMES_MAX = 24;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned WATCHDOG = 2000;
  localparam int unsigned EPOCHS = 8;

  typedef struct {
    int unsigned need;
    int unsigned col;
  } read_t;

  typedef struct {
    logic [WORD_W-1:0] data;
    nbr_syntax_t       syntax;
    longint unsigned   cycle;
  } expect_t;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            flush = 1'b0;

  logic                            idle;
  logic                            busy;
  job_t            [JOB_SLOTS-1:0] jobs;
  logic            [  READERS-1:0] rd_valid;
  logic            [  READERS-1:0] rd_ready;
  nbr_rd_req_t     [  READERS-1:0] rd_req;
  logic            [  READERS-1:0] data_valid;
  logic            [   WORD_W-1:0] cd_data;
  logic            [   WORD_W-1:0] fd_data;
  nbr_syntax_t                     fd_syntax;
  logic            [   WORD_W-1:0] chroma_data;
  logic            [          1:0] wr_valid;
  logic            [          1:0] wr_ready;
  nbr_wr_req_t     [          1:0] wr_req;
  logic            [   WORD_W-1:0] wr_data            [           2];
  nbr_syntax_t                     wr_syntax;

  // the same unit on a clock gated by its busy
  logic                            gated_clk;
  logic                            gated_idle;
  logic                            gated_busy;
  logic            [  READERS-1:0] gated_rd_ready;
  logic            [  READERS-1:0] gated_data_valid;
  logic            [   WORD_W-1:0] gated_cd_data;
  logic            [   WORD_W-1:0] gated_fd_data;
  nbr_syntax_t                     gated_fd_syntax;
  logic            [   WORD_W-1:0] gated_chroma_data;
  logic            [          1:0] gated_wr_ready;

  // epoch traffic
  int unsigned                     frames;
  int unsigned                     frame_width        [  FRAMES_MAX];
  int unsigned                     frame_height       [  FRAMES_MAX];
  int unsigned                     frame_base         [FRAMES_MAX+1];
  int unsigned                     total;
  int unsigned                     seq_base;

  // producer state
  int unsigned                     write_pos          [           2];
  int unsigned                     read_pos           [     READERS];
  read_t                           reads              [     READERS] [      $];
  bit                              read_open          [     READERS];
  bit                              read_waited        [     READERS];
  expect_t                         expected           [     READERS] [      $];

  // scoreboard of the top lines
  logic            [   WORD_W-1:0] line_data          [           2] [COLUMNS];
  nbr_syntax_t                     line_syntax        [     COLUMNS];
  int                              line_tag           [           2] [COLUMNS];

  // statistics
  longint unsigned                 cycle;
  longint unsigned                 last_progress;
  int unsigned                     reads_done;
  int unsigned                     writes_done;
  int unsigned                     reads_behind_write;
  int unsigned                     max_width_reads;
  int unsigned                     errors;
  bit                              traffic_on;

  always #1 clk = ~clk;

  assign jobs = '0;

  alr_nbr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_flush            (flush),
      .o_idle             (idle),
      .o_busy             (busy),
      .i_jobs             (jobs),
      .i_cd_valid         (rd_valid[0]),
      .o_cd_ready         (rd_ready[0]),
      .i_cd_req           (rd_req[0]),
      .o_cd_data_valid    (data_valid[0]),
      .o_cd_data          (cd_data),
      .i_fd_valid         (rd_valid[1]),
      .o_fd_ready         (rd_ready[1]),
      .i_fd_req           (rd_req[1]),
      .o_fd_data_valid    (data_valid[1]),
      .o_fd_data          (fd_data),
      .o_fd_syntax        (fd_syntax),
      .i_luma_wr_valid    (wr_valid[LUMA]),
      .o_luma_wr_ready    (wr_ready[LUMA]),
      .i_luma_wr_req      (wr_req[LUMA]),
      .i_luma_wr_data     (wr_data[LUMA]),
      .i_luma_wr_syntax   (wr_syntax),
      .i_chroma_valid     (rd_valid[2]),
      .o_chroma_ready     (rd_ready[2]),
      .i_chroma_req       (rd_req[2]),
      .o_chroma_data_valid(data_valid[2]),
      .o_chroma_data      (chroma_data),
      .i_chroma_wr_valid  (wr_valid[CHROMA]),
      .o_chroma_wr_ready  (wr_ready[CHROMA]),
      .i_chroma_wr_req    (wr_req[CHROMA]),
      .i_chroma_wr_data   (wr_data[CHROMA])
  );

  alr_clk_gate u_gate (
      .i_clk  (clk),
      .i_en   (gated_busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (gated_clk)
  );

  alr_nbr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) gated (
      .i_clk              (gated_clk),
      .i_rst_n            (rst_n),
      .i_flush            (flush),
      .o_idle             (gated_idle),
      .o_busy             (gated_busy),
      .i_jobs             (jobs),
      .i_cd_valid         (rd_valid[0]),
      .o_cd_ready         (gated_rd_ready[0]),
      .i_cd_req           (rd_req[0]),
      .o_cd_data_valid    (gated_data_valid[0]),
      .o_cd_data          (gated_cd_data),
      .i_fd_valid         (rd_valid[1]),
      .o_fd_ready         (gated_rd_ready[1]),
      .i_fd_req           (rd_req[1]),
      .o_fd_data_valid    (gated_data_valid[1]),
      .o_fd_data          (gated_fd_data),
      .o_fd_syntax        (gated_fd_syntax),
      .i_luma_wr_valid    (wr_valid[LUMA]),
      .o_luma_wr_ready    (gated_wr_ready[LUMA]),
      .i_luma_wr_req      (wr_req[LUMA]),
      .i_luma_wr_data     (wr_data[LUMA]),
      .i_luma_wr_syntax   (wr_syntax),
      .i_chroma_valid     (rd_valid[2]),
      .o_chroma_ready     (gated_rd_ready[2]),
      .i_chroma_req       (rd_req[2]),
      .o_chroma_data_valid(gated_data_valid[2]),
      .o_chroma_data      (gated_chroma_data),
      .i_chroma_wr_valid  (wr_valid[CHROMA]),
      .o_chroma_wr_ready  (gated_wr_ready[CHROMA]),
      .i_chroma_wr_req    (wr_req[CHROMA]),
      .i_chroma_wr_data   (wr_data[CHROMA])
  );

  function automatic int unsigned side_of(int unsigned reader);
    return (reader == 2) ? CHROMA : LUMA;
  endfunction

  function automatic int unsigned frame_of(int unsigned position);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      if (position < frame_base[frame+1]) begin
        return frame;
      end
    end
    return frames;
  endfunction

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  // frames of the next epoch, with one full-width frame now and then
  function automatic void plan_epoch(int unsigned epoch);
    frames = 6 + $urandom_range(0, 10);
    total  = 0;
    for (int unsigned frame = 0; frame < frames; frame++) begin
      frame_base[frame] = total;
      if ((frame == 3) && (epoch % 2 == 0)) begin
        frame_width[frame]  = COLUMNS;
        frame_height[frame] = 2;
      end else begin
        frame_width[frame]  = $urandom_range(1, 6);
        frame_height[frame] = $urandom_range(1, 5);
      end
      total += frame_width[frame] * frame_height[frame];
    end
    frame_base[frames] = total;
    for (int unsigned side = 0; side < 2; side++) begin
      write_pos[side] = 0;
      for (int unsigned column = 0; column < COLUMNS; column++) begin
        line_tag[side][column] = -1;
      end
    end
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      read_pos[reader] = 0;
      reads[reader].delete();
      read_open[reader] = 1'b0;
      expected[reader].delete();
    end
  endfunction

  // reads for one macroblock: any of top-left, top and top-right, in random order
  function automatic void plan_reads(int unsigned reader);
    int unsigned frame;
    int unsigned addr;
    int unsigned width;
    int unsigned x;
    read_t       item;
    frame = frame_of(read_pos[reader]);
    addr  = read_pos[reader] - frame_base[frame];
    width = frame_width[frame];
    x     = addr % width;
    reads[reader].delete();
    if (addr < width) begin
      return;
    end
    for (int offset = -1; offset <= 1; offset++) begin
      if ((int'(x) + offset >= 0) && (int'(x) + offset < int'(width)) && (($urandom_range(
              0, 3
          ) != 0) || (offset == 1) || (width == COLUMNS))) begin
        item.need = read_pos[reader] - width + offset;
        item.col  = x + offset;
        if ($urandom_range(0, 1) == 0) begin
          reads[reader].push_back(item);
        end else begin
          reads[reader].push_front(item);
        end
      end
    end
  endfunction

  // a commit may overwrite a column only after every reader of the line below has read it
  function automatic bit commit_allowed(int unsigned side);
    int unsigned frame;
    int unsigned addr;
    int unsigned width;
    int unsigned last_reader;
    frame       = frame_of(write_pos[side]);
    addr        = write_pos[side] - frame_base[frame];
    width       = frame_width[frame];
    last_reader = write_pos[side] + (((addr % width) < width - 1) ? 1 : 0);
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      if ((side_of(reader) == side) && (read_pos[reader] <= last_reader)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // a reader stays within three frames of the writer of its side
  function automatic bit read_allowed(int unsigned reader);
    return frame_of(read_pos[reader] + 1) <= frame_of(write_pos[side_of(reader)]) + 3;
  endfunction

  task automatic drive_idle();
    rd_valid = '0;
    wr_valid = '0;
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      read_open[reader] = 1'b0;
    end
  endtask

  // a gated clock must never change what the unit does
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (gated_idle != idle || gated_busy != busy || gated_rd_ready != rd_ready
          || gated_wr_ready != wr_ready || gated_data_valid != data_valid
          || (data_valid[0] && gated_cd_data != cd_data)
          || (data_valid[1] && (gated_fd_data != fd_data || gated_fd_syntax != fd_syntax))
          || (data_valid[2] && gated_chroma_data != chroma_data)) begin
        fail($sformatf("cycle %0d: gated unit differs from the unit on the free clock", cycle));
      end
    end
  end

  // sample handshakes and drive the next requests
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if ((rd_ready != '0) || (wr_ready != '0)) begin
        fail("ready during reset");
      end
    end
    if ((((rd_valid & rd_ready) != '0) || ((wr_valid & wr_ready) != '0)) && !busy) begin
      fail("transfer without busy");
    end

    // returned data
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      if (data_valid[reader] && rst_n && !flush) begin
        expect_t              item;
        logic    [WORD_W-1:0] data;
        data = (reader == 0) ? cd_data : ((reader == 1) ? fd_data : chroma_data);
        if (expected[reader].size() == 0) begin
          fail($sformatf("reader %0d: unexpected data", reader));
        end else begin
          item = expected[reader].pop_front();
          if (cycle != item.cycle + LATENCY) begin
            fail($sformatf("reader %0d: data after %0d cycles", reader, cycle - item.cycle));
          end
          if (data !== item.data) begin
            fail($sformatf("reader %0d: data %h, expected %h", reader, data, item.data));
          end
          if ((reader == 1) && (fd_syntax !== item.syntax)) begin
            fail($sformatf("reader 1: syntax %h, expected %h", fd_syntax, item.syntax));
          end
        end
      end
    end

    if (rst_n && !flush && traffic_on) begin
      // accepted commits
      for (int unsigned side = 0; side < 2; side++) begin
        if (wr_valid[side] && wr_ready[side]) begin
          line_data[side][wr_req[side].col] = wr_data[side];
          line_tag[side][wr_req[side].col]  = int'(write_pos[side]);
          if (side == LUMA) begin
            line_syntax[wr_req[side].col] = wr_syntax;
          end
          write_pos[side]++;
          writes_done++;
          last_progress = cycle;
        end
      end

      // accepted reads
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if (rd_valid[reader] && rd_ready[reader]) begin
          read_t       item;
          expect_t     result;
          int unsigned side;
          side = side_of(reader);
          item = reads[reader].pop_front();
          if (write_pos[side] <= item.need) begin
            fail($sformatf("reader %0d: macroblock %0d served before its commit", reader, item.need
                 ));
          end
          if (line_tag[side][item.col] != int'(item.need)) begin
            fail($sformatf(
                 "reader %0d: column %0d holds macroblock %0d, not %0d",
                 reader,
                 item.col,
                 line_tag[side][item.col],
                 item.need
                 ));
          end
          if (read_waited[reader]) begin
            reads_behind_write++;
          end
          if (frame_width[frame_of(item.need)] == COLUMNS) begin
            max_width_reads++;
          end
          result.data   = line_data[side][item.col];
          result.syntax = line_syntax[item.col];
          result.cycle  = cycle;
          expected[reader].push_back(result);
          read_open[reader] = 1'b0;
          reads_done++;
          last_progress = cycle;
        end
      end

      // reader progress and new requests
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        while (!read_open[reader] && (reads[reader].size() == 0) && (read_pos[reader] < total)
               && read_allowed(
            reader
        )) begin
          if (read_pos[reader] + 1 >= total) begin
            read_pos[reader] = total;
            break;
          end
          read_pos[reader]++;
          plan_reads(reader);
        end
        if (!read_open[reader] && (reads[reader].size() != 0) && ($urandom_range(0, 3) != 0)) begin
          read_t       item;
          int unsigned frame;
          item  = reads[reader][0];
          frame = frame_of(item.need);
          rd_req[reader].need_seq  <= FRAME_SEQ_W'(seq_base + frame);
          rd_req[reader].need_addr <= MB_ADDR_W'(item.need - frame_base[frame]);
          rd_req[reader].col       <= MB_X_W'(item.col);
          rd_valid[reader]         <= 1'b1;
          read_open[reader]   = 1'b1;
          read_waited[reader] = (write_pos[side_of(reader)] <= item.need);
        end else if (!read_open[reader]) begin
          rd_valid[reader] <= 1'b0;
        end
      end

      // new commits
      for (int unsigned side = 0; side < 2; side++) begin
        if ((wr_valid[side] && !wr_ready[side]) || (write_pos[side] >= total)) begin
          if (write_pos[side] >= total) begin
            wr_valid[side] <= 1'b0;
          end
        end else if (commit_allowed(side) && ($urandom_range(0, 2) != 0)) begin
          int unsigned frame;
          int unsigned addr;
          frame = frame_of(write_pos[side]);
          addr  = write_pos[side] - frame_base[frame];
          wr_req[side].seq           <= FRAME_SEQ_W'(seq_base + frame);
          wr_req[side].addr          <= MB_ADDR_W'(addr);
          wr_req[side].col           <= MB_X_W'(addr % frame_width[frame]);
          wr_req[side].last_in_frame <= (addr == frame_width[frame] * frame_height[frame] - 1);
          wr_data[side]              <= {$urandom(), $urandom(), $urandom(), $urandom()};
          if (side == LUMA) begin
            wr_syntax <= nbr_syntax_t'($urandom_range(0, 511));
          end
          wr_valid[side] <= 1'b1;
        end else begin
          wr_valid[side] <= 1'b0;
        end
      end

      if ((cycle - last_progress > WATCHDOG) && !epoch_done()) begin
        $fatal(1, "no progress for %0d cycles: writes %0d %0d, reads %0d %0d %0d of %0d", WATCHDOG,
               write_pos[0], write_pos[1], read_pos[0], read_pos[1], read_pos[2], total);
      end
    end
  end

  function automatic bit epoch_done();
    bit done;
    done = (write_pos[LUMA] >= total) && (write_pos[CHROMA] >= total);
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      done = done && (read_pos[reader] >= total) && (reads[reader].size() == 0)
             && !read_open[reader];
    end
    return done;
  endfunction

  task automatic start_epoch(int unsigned epoch);
    plan_epoch(epoch);
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      plan_reads(reader);
    end
    last_progress = cycle;
    traffic_on    = 1'b1;
  endtask

  task automatic stop_traffic();
    traffic_on = 1'b0;
    drive_idle();
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rd_valid   = '0;
    wr_valid   = '0;
    rd_req     = '0;
    wr_req     = '0;
    wr_syntax  = '0;
    traffic_on = 1'b0;
    seq_base   = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // control changes on the falling edge, away from the sampling edge
    for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
      int unsigned cut;
      start_epoch(epoch);
      cut = (epoch % 3 == 0) ? 0 : $urandom_range(20, 300);
      if (cut == 0) begin
        while (!epoch_done()) @(negedge clk);
        repeat (LATENCY + 1) @(negedge clk);
      end else begin
        repeat (cut) @(negedge clk);
      end
      stop_traffic();
      if (epoch % 3 == 1) begin
        flush = 1'b1;
        repeat ($urandom_range(1, 6)) @(negedge clk);
        while (!idle) @(negedge clk);
        flush    = 1'b0;
        seq_base = 0;
      end else if (epoch % 3 == 2) begin
        rst_n = 1'b0;
        repeat ($urandom_range(1, 6)) @(negedge clk);
        rst_n    = 1'b1;
        seq_base = 0;
      end else begin
        @(negedge clk);
        seq_base += frames;
        if (!idle || busy) begin
          fail("not idle after the traffic drained");
        end
      end
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if ((epoch % 3 == 0) && (expected[reader].size() != 0)) begin
          fail($sformatf("reader %0d: %0d reads never returned", reader, expected[reader].size()));
        end
      end
    end

    $display("reads %0d, commits %0d, reads that waited for a commit %0d, full-width reads %0d",
             reads_done, writes_done, reads_behind_write, max_width_reads);
    if (reads_behind_write < 20) begin
      fail("too few reads waited for their commit");
    end
    if (max_width_reads == 0) begin
      fail("no read of a full-width frame");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "simulation time limit");
  end

endmodule
