module tb_loop;
  import alr_pkg::*;
  import alr_loop_pkg::*;

  localparam int unsigned ROWBUF_LATENCY = 2;
  localparam int unsigned NBR_LATENCY = 2;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned LOOP_BOUND = 400;
  localparam int unsigned MB_BOUND = 770;
  localparam int unsigned SETUP_TO_OFFER = 5;

  typedef struct {
    int                           frame;
    int                           addr;
    int                           x;
    int                           y;
    bit [3:0]                     avail;
    bit                           first_in_slice;
    bit                           last_in_slice;
    int                           qp;
    bit                           i16;
    int                           i16_mode;
    int                           cand_count[4];
    int                           cand_mode[4][4];
    int                           final_mode[4];
    int                           cbp_luma;
    int                           cost[4][4];
    logic [15:0][15:0][PIX_W-1:0] src;
    int                           levels[256];
    logic [WORD_W-1:0]            bottom;
    logic [15:0][15:0][PIX_W-1:0] recon;
    bit                           reduced;
    bit                           coarse_i16;
    int                           coarse_mode;
  } mb_t;

  typedef struct {
    int    index;
    int    width_mbs;
    int    height_mbs;
    int    qp;
    string name;
    int    first;
    int    count;
    string budget;
    int    limit;
    string run;
    int    low;
    int    high;
  } frame_t;

  typedef struct {
    longint            due;
    logic [WORD_W-1:0] data;
    nbr_syntax_t       syntax;
  } read_t;

  logic                            clk;
  logic                            fd_clk;
  logic                            rec_clk;
  logic                            rst_n;
  logic                            flush;

  job_t          [  JOB_SLOTS-1:0] jobs;
  logic                            mb_valid;
  logic                            mb_ready;
  loop_mb_t                        mb_in;
  logic                            rb_valid;
  logic                            rb_ready;
  rowbuf_addr_t                    rb_addr;
  logic                            rb_data_valid;
  logic          [     WORD_W-1:0] rb_data;
  logic                            row_release;
  logic                            nbr_valid;
  logic                            nbr_ready;
  nbr_rd_req_t                     nbr_req;
  logic                            nbr_data_valid;
  logic          [     WORD_W-1:0] nbr_data;
  nbr_syntax_t                     nbr_syntax;
  logic                            blk_valid;
  logic                            blk_ready;
  rec_blk_t                        blk;
  logic                            done_valid;
  rec_done_t                       done;
  logic          [ COEF_SLOTS-1:0] slot_free;
  logic                            info_valid;
  logic          [COEF_SLOT_W-1:0] info_slot;
  mb_luma_info_t                   info;
  logic                            coef_wr_valid;
  logic          [COEF_SLOT_W-1:0] coef_wr_slot;
  logic          [            4:0] coef_wr_word;
  logic          [COEF_WORD_W-1:0] coef_wr_data;
  logic                            nbr_wr_valid;
  logic                            nbr_wr_ready;
  nbr_wr_req_t                     nbr_wr_req;
  logic          [     WORD_W-1:0] nbr_wr_data;
  nbr_syntax_t                     nbr_wr_syntax;
  logic                            recon_wr_valid;
  logic          [COEF_SLOT_W-1:0] recon_wr_slot;
  logic          [            3:0] recon_wr_row;
  logic          [ LINE_BYTES-1:0] recon_wr_mask;
  logic          [     WORD_W-1:0] recon_wr_data;
  logic                            fd_idle;
  logic                            fd_busy;
  logic                            rec_idle;
  logic                            rec_busy;

  // vectors
  mb_t                             mbs               [            $];
  frame_t                          frames            [            $];

  // testbench state
  bit                              stalls;
  int                              errors;
  longint                          cycle;
  longint                          last_progress;
  int                              row_first         [ROW_SLOTS_MAX];
  int                              row_slot_next;
  int                              seq_frame         [            4];
  int                              stream_seq;
  int                              accepted;
  int                              accept_order      [            $];
  int                              slot_mb           [   COEF_SLOTS] [  $];
  logic          [COEF_WORD_W-1:0] slot_words        [   COEF_SLOTS] [ 32];
  bit            [           31:0] slot_written      [   COEF_SLOTS];
  int                              slot_hold         [   COEF_SLOTS];
  logic          [     WORD_W-1:0] slot_recon        [   COEF_SLOTS] [ 16];
  int                              slot_recon_count  [   COEF_SLOTS] [256];
  int                              recon_checked;
  read_t                           rb_pending        [            $];
  read_t                           nbr_pending       [            $];
  logic          [     WORD_W-1:0] top_line          [          512];
  nbr_syntax_t                     top_syntax        [          512];
  int                              top_owner         [          512];
  int                              commit_seq;
  int                              commit_count;
  int                              infos_seen;
  int                              infos_total;
  int                              reduced_total;
  int                              commits_seen;
  int                              releases_seen;
  int                              rows_expected;
  bit                              rb_allow;
  bit                              nbr_allow;
  bit                              nbr_wr_allow;

  // open macroblocks and their commits, for a_loop_mb_bound
  logic          [            3:0] mb_live;
  logic          [            3:0] mb_done           [            4];
  logic          [            9:0] mb_age            [            4];
  int unsigned                     mb_age_max;

  // measurement
  longint                          fd_enabled;
  longint                          rec_enabled;
  longint                          last_commit_cycle;
  longint                          info_first;
  longint                          info_last;
  int                              info_frame;
  int                              info_max;
  longint                          fd_at_first;
  longint                          rec_at_first;
  longint                          fd_at_last;
  longint                          rec_at_last;
  int                              loop_max;
  longint                          offer_at          [int];
  longint                          commit_at         [int];
  longint                          accept_at         [int];
  longint                          info_at           [int];
  longint                          loop_time         [int];
  longint                          last_record;
  longint                          opened_at         [int];
  bit            [            3:0] runs_seen         [int];
  int                              tag_mb            [            4];
  longint                          progress_max;
  bit                              probability;
  bit                              trace_runs;
  int                              budget_rows;
  int                              schedule_errors;
  int                              budget_met;
  int                              order_frames;
  int                              flush_frame;
  int                              flush_mb;
  int                              reset_frame;
  int                              reset_mb;
  longint                          block_total;
  int                              block_count;
  int                              block_max;
  int                              wins              [            4];
  int                              restarts;
  int                              first_dropped;
  int                              type_changes;
  int                              abort_restarts;
  bit                              restart_seen;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  alr_clk_gate u_fd_gate (
      .i_clk  (clk),
      .i_en   (fd_busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (fd_clk)
  );

  alr_clk_gate u_rec_gate (
      .i_clk  (clk),
      .i_en   (rec_busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (rec_clk)
  );

  alr_fd u_fd (
      .i_clk           (fd_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .o_idle          (fd_idle),
      .o_busy          (fd_busy),
      .i_jobs          (jobs),
      .i_mb_valid      (mb_valid),
      .o_mb_ready      (mb_ready),
      .i_mb            (mb_in),
      .o_rb_valid      (rb_valid),
      .i_rb_ready      (rb_ready),
      .o_rb_addr       (rb_addr),
      .i_rb_data_valid (rb_data_valid),
      .i_rb_data       (rb_data),
      .o_row_release   (row_release),
      .o_nbr_valid     (nbr_valid),
      .i_nbr_ready     (nbr_ready),
      .o_nbr_req       (nbr_req),
      .i_nbr_data_valid(nbr_data_valid),
      .i_nbr_data      (nbr_data),
      .i_nbr_syntax    (nbr_syntax),
      .o_blk_valid     (blk_valid),
      .i_blk_ready     (blk_ready),
      .o_blk           (blk),
      .i_rec_done_valid(done_valid),
      .i_rec_done      (done),
      .i_coef_slot_free(slot_free),
      .o_info_valid    (info_valid),
      .o_info_slot     (info_slot),
      .o_info          (info)
  );

  alr_rec u_rec (
      .i_clk           (rec_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .o_idle          (rec_idle),
      .o_busy          (rec_busy),
      .i_blk_valid     (blk_valid),
      .o_blk_ready     (blk_ready),
      .i_blk           (blk),
      .o_done_valid    (done_valid),
      .o_done          (done),
      .o_coef_wr_valid (coef_wr_valid),
      .o_coef_wr_slot  (coef_wr_slot),
      .o_coef_wr_word  (coef_wr_word),
      .o_coef_wr_data  (coef_wr_data),
      .o_recon_wr_valid(recon_wr_valid),
      .o_recon_wr_slot (recon_wr_slot),
      .o_recon_wr_row  (recon_wr_row),
      .o_recon_wr_mask (recon_wr_mask),
      .o_recon_wr_data (recon_wr_data),
      .o_nbr_wr_valid  (nbr_wr_valid),
      .i_nbr_wr_ready  (nbr_wr_ready),
      .o_nbr_wr_req    (nbr_wr_req),
      .o_nbr_wr_data   (nbr_wr_data),
      .o_nbr_wr_syntax (nbr_wr_syntax)
  );

  task automatic load_vectors();
    int     fd;
    string  kind;
    int     value;
    frame_t frame;
    mb_t    mb;
    fd = $fopen("loop_vectors.txt", "r");
    if (fd == 0) $fatal(1, "loop_vectors.txt missing");
    forever begin
      void'($fscanf(fd, "%s", kind));
      if (kind == "E") break;
      if (kind == "F") begin
        if (frames.size() > 0)
          frames[frames.size()-1].count = mbs.size() - frames[frames.size()-1].first;
        void'($fscanf(
            fd,
            "%d %d %d %d %s %s %s %d %d",
            frame.index,
            frame.width_mbs,
            frame.height_mbs,
            frame.qp,
            frame.name,
            frame.budget,
            frame.run,
            frame.low,
            frame.high
        ));
        frame.limit = 0;
        for (int k = 0; k < frame.budget.len(); k++) begin
          if (frame.budget[k] == ":") begin
            frame.limit  = frame.budget.substr(k + 1, frame.budget.len() - 1).atoi();
            frame.budget = frame.budget.substr(0, k - 1);
            break;
          end
        end
        frame.first = mbs.size();
        frame.count = 0;
        frames.push_back(frame);
      end else if (kind == "M") begin
        int fields[61];
        for (int k = 0; k < 61; k++) void'($fscanf(fd, "%d", fields[k]));
        mb.frame          = frames.size() - 1;
        mb.addr           = fields[0];
        mb.x              = fields[1];
        mb.y              = fields[2];
        mb.avail          = {1'(fields[6]), 1'(fields[5]), 1'(fields[4]), 1'(fields[3])};
        mb.first_in_slice = 1'(fields[7]);
        mb.last_in_slice  = 1'(fields[8]);
        mb.qp             = fields[9];
        mb.i16            = 1'(fields[10]);
        mb.i16_mode       = fields[11];
        for (int b = 0; b < 4; b++) begin
          mb.cand_count[b] = fields[12+b];
          for (int r = 0; r < 4; r++) mb.cand_mode[b][r] = fields[16+4*b+r];
          mb.final_mode[b] = fields[32+b];
        end
        mb.cbp_luma    = fields[44];
        mb.reduced     = 1'b0;
        mb.coarse_i16  = mb.i16;
        mb.coarse_mode = mb.i16_mode;
        for (int b = 0; b < 4; b++) begin
          for (int r = 0; r < 4; r++) mb.cost[b][r] = fields[45+4*b+r];
        end
      end else if (kind == "R") begin
        // a reduced macroblock keeps the coarse decision in its descriptor
        void'($fscanf(fd, "%d", value));
        mb.coarse_i16 = 1'(value);
        void'($fscanf(fd, "%d", mb.coarse_mode));
        mb.reduced = 1'b1;
      end else if (kind == "S") begin
        for (int k = 0; k < 256; k++) begin
          void'($fscanf(fd, "%d", value));
          mb.src[k/16][k%16] = PIX_W'(value);
        end
      end else if (kind == "W") begin
        for (int k = 0; k < 256; k++) void'($fscanf(fd, "%d", mb.levels[k]));
      end else if (kind == "B") begin
        for (int k = 0; k < 16; k++) begin
          void'($fscanf(fd, "%d", value));
          mb.bottom[8*k+:8] = PIX_W'(value);
        end
      end else if (kind == "P") begin
        for (int k = 0; k < 256; k++) begin
          void'($fscanf(fd, "%d", value));
          mb.recon[k/16][k%16] = PIX_W'(value);
        end
        mbs.push_back(mb);
      end else begin
        $fatal(1, "bad vector token %s", kind);
      end
    end
    frames[frames.size()-1].count = mbs.size() - frames[frames.size()-1].first;
    $fclose(fd);
  endtask

  function automatic loop_mb_t descriptor(int index, int seq, int row_slot);
    loop_mb_t d;
    mb_t      mb;
    frame_t   frame;
    mb                      = mbs[index];
    frame                   = frames[mb.frame];
    d                       = '0;
    d.cd.pos.job            = JOB_W'(mb.frame % JOB_SLOTS);
    d.cd.pos.frame_seq      = FRAME_SEQ_W'(seq);
    d.cd.pos.mb_x           = MB_X_W'(mb.x);
    d.cd.pos.mb_y           = MB_Y_W'(mb.y);
    d.cd.pos.mb_addr        = MB_ADDR_W'(mb.addr);
    d.cd.pos.row_slot       = ROW_SLOT_W'(row_slot);
    d.cd.pos.first_in_slice = mb.first_in_slice;
    d.cd.pos.last_in_slice  = mb.last_in_slice;
    d.cd.pos.last_in_row    = (mb.x == frame.width_mbs - 1);
    d.cd.pos.last_in_frame  = (mb.addr == frame.count - 1);
    d.cd.pos.avail_a        = mb.avail[0];
    d.cd.pos.avail_b        = mb.avail[1];
    d.cd.pos.avail_c        = mb.avail[2];
    d.cd.pos.avail_d        = mb.avail[3];
    d.cd.i16                = mb.coarse_i16;
    d.cd.i16_mode           = 2'(mb.coarse_mode);
    for (int b = 0; b < 4; b++) begin
      d.cd.cand_count[b] = mb.coarse_i16 ? 3'd0 : 3'(mb.cand_count[b]);
      for (int r = 0; r < 4; r++) d.cd.cand_mode[b][r] = 4'(mb.cand_mode[b][r]);
    end
    d.qp      = QP_W'(mb.qp);
    d.reduced = mb.reduced;
    return d;
  endfunction

  // models lose everything in flight on an abort
  function automatic void clear_models();
    offer_at.delete();
    commit_at.delete();
    accept_at.delete();
    info_at.delete();
    loop_time.delete();
    last_record = 0;
    opened_at.delete();
    runs_seen.delete();
    rb_pending.delete();
    nbr_pending.delete();
    accept_order.delete();
    for (int s = 0; s < COEF_SLOTS; s++) begin
      slot_mb[s].delete();
      slot_written[s] = '0;
      slot_hold[s]    = 0;
      for (int k = 0; k < 256; k++) slot_recon_count[s][k] = 0;
    end
    slot_free     = '1;
    accepted      = 0;
    infos_seen    = 0;
    commit_seq    = 0;
    commit_count  = 0;
    rows_expected = 0;
    releases_seen = 0;
    for (int col = 0; col < 512; col++) top_owner[col] = -1;
  endfunction

  // source rows
  always @(posedge clk) begin
    rb_allow <= !stalls || ($urandom_range(99, 0) < 70);
    if (!rst_n || flush) begin
      rb_data_valid <= 1'b0;
    end else begin
      if (rb_valid && rb_ready) begin
        read_t entry;
        mb_t   mb;
        int    index;
        int    slot;
        slot       = int'(rb_addr.row_slot);
        index      = row_first[slot];
        index      = index + int'(rb_addr.mb_x);
        mb         = mbs[index];
        entry.due  = cycle + ROWBUF_LATENCY;
        entry.data = mb.src[rb_addr.line];
        rb_pending.push_back(entry);
      end
      rb_data_valid <= 1'b0;
      if (rb_pending.size() > 0 && rb_pending[0].due <= cycle + 1) begin
        read_t entry;
        entry = rb_pending.pop_front();
        rb_data_valid <= 1'b1;
        rb_data       <= entry.data;
      end
      if (row_release) begin
        releases_seen <= releases_seen + 1;
      end
    end
  end
  assign rb_ready = rb_allow;

  // top line and commit scoreboard
  always_comb begin
    bit committed;
    // a read never refers to a frame older than the one being committed
    committed = (int'(nbr_req.need_seq) == commit_seq) && (int'(nbr_req.need_addr) < commit_count);
    nbr_ready = nbr_allow && committed;
  end

  always @(posedge clk) begin
    nbr_allow    <= !stalls || ($urandom_range(99, 0) < 70);
    nbr_wr_allow <= !stalls || ($urandom_range(99, 0) < 60);
    if (!rst_n || flush) begin
      nbr_data_valid <= 1'b0;
    end else begin
      if (nbr_valid && nbr_ready) begin
        read_t entry;
        if (top_owner[nbr_req.col] != int'(nbr_req.need_addr)) begin
          $error("read of column %0d wants macroblock %0d of seq %0d, column holds %0d",
                 nbr_req.col, nbr_req.need_addr, nbr_req.need_seq, top_owner[nbr_req.col]);
          errors++;
        end
        entry.due    = cycle + NBR_LATENCY;
        entry.data   = top_line[nbr_req.col];
        entry.syntax = top_syntax[nbr_req.col];
        nbr_pending.push_back(entry);
      end
      nbr_data_valid <= 1'b0;
      if (nbr_pending.size() > 0 && nbr_pending[0].due <= cycle + 1) begin
        read_t entry;
        entry = nbr_pending.pop_front();
        nbr_data_valid <= 1'b1;
        nbr_data       <= entry.data;
        nbr_syntax     <= entry.syntax;
      end
      if (nbr_wr_valid && nbr_wr_ready) begin
        mb_t mb;
        int  index;
        index = frames[seq_frame[commit_seq]].first + commit_count;
        mb    = mbs[index];
        if (int'(nbr_wr_req.seq) != commit_seq || int'(nbr_wr_req.addr) != commit_count
            || int'(nbr_wr_req.col) != mb.x || nbr_wr_req.last_in_frame != (commit_count ==
            frames[mb.frame].count - 1)) begin
          $error("top-line commit seq %0d addr %0d col %0d, expected seq %0d addr %0d",
                 nbr_wr_req.seq, nbr_wr_req.addr, nbr_wr_req.col, commit_seq, commit_count);
          errors++;
        end
        if (nbr_wr_data !== mb.bottom) begin
          $error("%s macroblock %0d bottom line %h, expected %h", frames[mb.frame].name, mb.addr,
                 nbr_wr_data, mb.bottom);
          errors++;
        end
        if ((nbr_wr_syntax.i8x8 != !mb.i16) || (!mb.i16
            && ((int'(nbr_wr_syntax.mode2) != mb.final_mode[2])
            || (int'(nbr_wr_syntax.mode3) != mb.final_mode[3])))) begin
          $error("%s macroblock %0d top-line syntax %h", frames[mb.frame].name, mb.addr,
                 nbr_wr_syntax);
          errors++;
        end
        top_line[nbr_wr_req.col]   <= nbr_wr_data;
        top_syntax[nbr_wr_req.col] <= nbr_wr_syntax;
        top_owner[nbr_wr_req.col]  <= int'(nbr_wr_req.addr);
        if (nbr_wr_req.last_in_frame) begin
          commit_seq   <= (commit_seq + 1) % 4;
          commit_count <= 0;
        end else begin
          commit_count <= commit_count + 1;
        end
        commits_seen  <= commits_seen + 1;
        last_progress <= cycle;
        if (!stalls) begin
          if (last_commit_cycle != 0 && int'(cycle - last_commit_cycle) > loop_max) begin
            loop_max <= int'(cycle - last_commit_cycle);
          end
          last_commit_cycle <= cycle;
        end
      end
    end
  end
  assign nbr_wr_ready = nbr_wr_allow;

  // coefficient buffer
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (mb_valid && mb_ready) begin
        slot_mb[accepted%COEF_SLOTS].push_back(accept_order[accepted]);
        forget(accept_order[accepted]);
        accept_at[accept_order[accepted]] = cycle;
        accepted <= accepted + 1;
      end
      if (coef_wr_valid) begin
        if (!slot_free[coef_wr_slot]) begin
          $error("coefficient write to slot %0d, which is not free", coef_wr_slot);
          errors++;
        end
        slot_words[coef_wr_slot][coef_wr_word]   <= coef_wr_data;
        slot_written[coef_wr_slot][coef_wr_word] <= 1'b1;
      end
      if (recon_wr_valid) begin
        if (!slot_free[recon_wr_slot]) begin
          $error("reconstruction write to slot %0d, which is not free", recon_wr_slot);
          errors++;
        end
        if (slot_mb[recon_wr_slot].size() == 0) begin
          $error("reconstruction write to slot %0d, which holds no macroblock", recon_wr_slot);
          errors++;
        end
        if (info_valid && (info_slot == recon_wr_slot)) begin
          $error("reconstruction write to slot %0d with its info record", recon_wr_slot);
          errors++;
        end
        for (int column = 0; column < 16; column++) begin
          if (recon_wr_mask[column]) begin
            slot_recon[recon_wr_slot][recon_wr_row][8*column+:8] = recon_wr_data[8*column+:8];
            slot_recon_count[recon_wr_slot][16*recon_wr_row+column]++;
          end
        end
      end
      for (int s = 0; s < COEF_SLOTS; s++) begin
        if (slot_hold[s] > 0) begin
          slot_hold[s] <= slot_hold[s] - 1;
          if (slot_hold[s] == 1) slot_free[s] <= 1'b1;
        end
      end
      if (info_valid) begin
        mb_t mb;
        int  index;
        if (slot_mb[info_slot].size() == 0) begin
          $fatal(1, "info record for slot %0d without a macroblock", info_slot);
        end
        index          = slot_mb[info_slot].pop_front();
        mb             = mbs[index];
        info_at[index] = cycle;
        if (trace_runs)
          $display(
              "%0d: record macroblock %0d, accepted in cycle %0d", cycle, index, accept_at[index]
          );
        loop_time[index] = cycle - (accept_at[index] > last_record ? accept_at[index] : last_record);
        last_record = cycle;
        if (!stalls && opened_at.exists(index)) begin
          if (cycle - opened_at[index] > progress_max) progress_max = cycle - opened_at[index];
          if (cycle - opened_at[index] > LOOP_BOUND) begin
            $error("%s macroblock %0d took %0d cycles from its first run to its record",
                   frames[mb.frame].name, mb.addr, cycle - opened_at[index]);
            errors++;
          end
        end
        if (slot_written[info_slot] != '1) begin
          $error("info record for slot %0d before every word was written (%h)", info_slot,
                 slot_written[info_slot]);
          errors++;
        end
        for (int word = 0; word < 32; word++) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (slot_words[info_slot][word][16*lane+:16] !== 16'(mb.levels[8*word+lane])) begin
              $error("%s macroblock %0d level %0d is %0d, expected %0d", frames[mb.frame].name,
                     mb.addr, 8 * word + lane, $signed(slot_words[info_slot][word][16*lane+:16]),
                     mb.levels[8*word+lane]);
              errors++;
            end
          end
        end
        for (int k = 0; k < 256; k++) begin
          logic [PIX_W-1:0] sample;
          sample = slot_recon[info_slot][k/16][8*(k%16)+:8];
          if (slot_recon_count[info_slot][k] != 1) begin
            $error("%s macroblock %0d reconstruction of sample %0d written %0d times",
                   frames[mb.frame].name, mb.addr, k, slot_recon_count[info_slot][k]);
            errors++;
          end else if (sample !== mb.recon[k/16][k%16]) begin
            $error("%s macroblock %0d reconstruction at (%0d, %0d) is %0d, expected %0d",
                   frames[mb.frame].name, mb.addr, k % 16, k / 16, sample, mb.recon[k/16][k%16]);
            errors++;
          end
          slot_recon_count[info_slot][k] = 0;
        end
        recon_checked <= recon_checked + 1;
        if (int'(info.pos.mb_addr) != mb.addr || info.i16 != mb.i16
            || (mb.i16 && int'(info.i16_mode) != mb.i16_mode) || int'(info.qp) != mb.qp
            || int'(info.cbp_luma) != mb.cbp_luma) begin
          $error("%s macroblock %0d info addr %0d i16 %0d mode %0d qp %0d cbp %0d",
                 frames[mb.frame].name, mb.addr, info.pos.mb_addr, info.i16, info.i16_mode,
                 info.qp, info.cbp_luma);
          errors++;
        end
        for (int b = 0; b < 4; b++) begin
          if (int'(info.modes[b]) != (mb.i16 ? 0 : mb.final_mode[b])) begin
            $error("%s macroblock %0d block %0d recorded mode %0d, expected %0d",
                   frames[mb.frame].name, mb.addr, b, info.modes[b], mb.i16 ? 0 : mb.final_mode[b]);
            errors++;
          end
        end
        if (!stalls) begin
          if (info_frame == 0) begin
            info_first   <= cycle;
            fd_at_first  <= fd_enabled;
            rec_at_first <= rec_enabled;
          end else if (int'(cycle - info_last) > info_max) begin
            info_max <= int'(cycle - info_last);
          end
          info_last   <= cycle;
          fd_at_last  <= fd_enabled;
          rec_at_last <= rec_enabled;
          info_frame  <= info_frame + 1;
        end
        slot_free[info_slot]    <= 1'b0;
        slot_written[info_slot] <= '0;
        slot_hold[info_slot]    <= stalls ? $urandom_range(60, 1) : 1;
        infos_seen              <= infos_seen + 1;
        infos_total             <= infos_total + 1;
        reduced_total           <= reduced_total + int'(mb.reduced);
        last_progress           <= cycle;
      end
    end
  end

  // a macroblock can be sent again in a later pass
  function automatic void forget(int index);
    for (int b = 0; b < 4; b++) begin
      offer_at.delete(4 * index + b);
      commit_at.delete(4 * index + b);
      runs_seen.delete(4 * index + b);
    end
    opened_at.delete(index);
    info_at.delete(index);
    loop_time.delete(index);
  endfunction

  // macroblock of a run, from its coefficient slot
  function automatic int slot_owner(int slot);
    if (slot_mb[slot].size() == 0) return -1;
    return slot_mb[slot][0];
  endfunction

  // ranks that may enter alr_rec: the first, then each one cheaper than all before it
  function automatic bit [3:0] expected_runs(int index, int b);
    bit [3:0] runs;
    int       best;
    runs = 4'b0001;
    best = mbs[index].cost[b][0];
    for (int r = 1; r < mbs[index].cand_count[b]; r++) begin
      if (mbs[index].cost[b][r] < best) begin
        runs[r] = 1'b1;
        best    = mbs[index].cost[b][r];
      end
    end
    return runs;
  endfunction

  function automatic string cost_text(int index, int b);
    string text;
    text = $sformatf("%0d", mbs[index].cost[b][0]);
    for (int r = 1; r < mbs[index].cand_count[b]; r++) begin
      text = {text, $sformatf(" %0d", mbs[index].cost[b][r])};
    end
    return text;
  endfunction

  // schedule faults repeat on every block, so only the first few are printed
  function automatic void schedule_error(string text);
    if (schedule_errors < 30) $display("ERROR %s", text);
    schedule_errors++;
    errors++;
  endfunction

  function automatic string block_name(int index, int b);
    return
        $sformatf("%s macroblock %0d block %0d", frames[mbs[index].frame].name, mbs[index].addr, b);
  endfunction

  // port monitor: runs, decisions and commits between alr_fd and alr_rec
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || flush) begin
      tag_mb = '{default: -1};
    end else begin
      if (fd_busy) fd_enabled <= fd_enabled + 1;
      if (rec_busy) rec_enabled <= rec_enabled + 1;

      // first offer of each block or quadrant
      if (blk_valid && blk.op == REC_RUN) begin
        int index;
        index = slot_owner(int'(blk.slot));
        if (index >= 0 && !offer_at.exists(4 * index + int'(blk.blk))) begin
          offer_at[4*index+int'(blk.blk)] = cycle;
          if (!opened_at.exists(index)) opened_at[index] = cycle;
        end
      end

      restart_seen <= blk_valid && blk_ready && blk.op == REC_RUN && !blk.i16 && blk.cand != 0;
      if (trace_runs && blk_valid && blk_ready) begin
        $display("%0d: %s tag %0d block %0d rank %0d i16 %0d slot %0d macroblock %0d", cycle,
                 blk.op == REC_RUN ? "run" : "decision", blk.tag, blk.blk, blk.cand, blk.i16,
                 blk.slot, slot_owner(int'(blk.slot)));
      end
      if (trace_runs && done_valid && done.commit) begin
        $display("%0d: commit tag %0d block %0d", cycle, done.tag, done.blk);
      end
      if (blk_valid && blk_ready && blk.op == REC_RUN) begin
        int index;
        int key;
        index = slot_owner(int'(blk.slot));
        if (index < 0) begin
          $error("run for slot %0d, which holds no macroblock", blk.slot);
          errors++;
        end else begin
          tag_mb[blk.tag] = index;
          key             = 4 * index + int'(blk.blk);
          if (!blk.i16 && blk.cand != 0) restarts <= restarts + 1;
          if (!blk.i16 && !runs_seen.exists(key)) runs_seen[key] = '0;
          if (!blk.i16 && probability) begin
            bit [3:0] expected;
            expected = expected_runs(index, int'(blk.blk));
            if (!expected[blk.cand] || runs_seen[key][blk.cand]
                || (runs_seen[key] >> blk.cand) != '0) begin
              schedule_error($sformatf(
                             "%s: costs %s, candidate %0d entered alr_rec after %b, expected only %b in rank order",
                             block_name(
                                 index, int'(blk.blk)
                             ),
                             cost_text(
                                 index, int'(blk.blk)
                             ),
                             blk.cand,
                             runs_seen[key],
                             expected
                             ));

            end
          end
          if (!blk.i16) runs_seen[key][blk.cand] = 1'b1;
        end
      end

      if (done_valid && done.commit) begin
        int index;
        index = tag_mb[done.tag];
        if (index < 0) begin
          $error("commit of tag %0d block %0d before any run of it", done.tag, done.blk);
          errors++;
        end else begin
          int key;
          key            = 4 * index + int'(done.blk);
          commit_at[key] = cycle;
          if (!mbs[index].i16 && !mbs[index].reduced) begin
            int rank;
            rank = 0;
            for (int r = 0; r < mbs[index].cand_count[done.blk]; r++) begin
              if (mbs[index].cand_mode[done.blk][r] == mbs[index].final_mode[done.blk]) begin
                rank = r;
                break;
              end
            end
            wins[rank] <= wins[rank] + 1;
            if (probability && !runs_seen[key][rank]) begin
              schedule_error($sformatf(
                             "%s: costs %s, committed after the runs %b, which lack the winner %0d",
                             block_name(
                                 index, int'(done.blk)
                             ),
                             cost_text(
                                 index, int'(done.blk)
                             ),
                             runs_seen[key],
                             rank
                             ));
            end

            // candidate 0 waited for the port until a cheaper candidate replaced it
            if (runs_seen.exists(key) && !runs_seen[key][0]) begin
              if (first_dropped < 8) begin
                $display(
                    "%0d: %s: costs %s, runs %b, rank %0d committed without a run of candidate 0",
                    cycle, block_name(index, int'(done.blk)), cost_text(index, int'(done.blk)),
                    runs_seen[key], rank);
              end
              first_dropped++;
            end
          end
          if (!stalls && !mbs[index].i16 && !mbs[index].reduced) begin
            longint latency;
            latency = cycle - offer_at[key];
            block_total <= block_total + latency;
            block_count <= block_count + 1;
            if (int'(latency) > block_max) block_max <= int'(latency);
          end
        end
      end

      if (cycle - last_progress > WATCHDOG)
        $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG);
    end
  end

  task automatic do_reset(bit full);
    @(negedge clk);
    if (full) rst_n = 1'b0;
    else flush = 1'b1;
    mb_valid = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    flush = 1'b0;
    clear_models();
  endtask

  task automatic run_frames(int abort_frame, int abort_mb, bit abort_reset);
    foreach (frames[f]) begin
      frame_t frame;
      int     row_slot;
      if (frames[f].run == "timing") continue;
      frame                        = frames[f];
      jobs[f%JOB_SLOTS].width_mbs  = MB_X_W'(frame.width_mbs);
      jobs[f%JOB_SLOTS].height_mbs = MB_Y_W'(frame.height_mbs);
      jobs[f%JOB_SLOTS].frame_mbs  = MB_ADDR_W'(frame.count);
      seq_frame[stream_seq]        = f;
      for (int n = 0; n < frame.count; n++) begin
        int index;
        index = frame.first + n;
        if (f == abort_frame && n == abort_mb) begin
          int guard;
          // abort while a later candidate is inside alr_rec
          guard = 0;
          while (!restart_seen && guard < WATCHDOG) begin
            @(negedge clk);
            guard++;
          end
          if (restart_seen) abort_restarts++;
          repeat ($urandom_range(8, 1)) @(negedge clk);
          do_reset(abort_reset);
          $display("%s after %0d macroblocks of %s%s", abort_reset ? "reset" : "flush", n,
                   frame.name, guard < WATCHDOG ? ", with a later candidate in flight" : "");
          stream_seq = 0;
          break;
        end
        if (mbs[index].x == 0) begin
          row_slot            = row_slot_next;
          row_first[row_slot] = index;
          row_slot_next       = (row_slot_next + 1) % ROW_SLOTS_MAX;
          rows_expected++;
        end
        mb_valid = 1'b1;
        mb_in    = descriptor(index, stream_seq, row_slot);
        accept_order.push_back(index);
        forever begin
          @(posedge clk);
          if (mb_ready) break;
        end
        @(negedge clk);
        mb_valid = 1'b0;
        mb_in    = 'x;
        if (stalls) repeat ($urandom_range(6, 0)) @(negedge clk);
        if (n == frame.count - 1) stream_seq = (stream_seq + 1) % 4;
      end
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (!(fd_idle && rec_idle && infos_seen == accepted)) begin
      @(negedge clk);
      guard++;
      if (guard > WATCHDOG) $fatal(1, "drain timed out");
    end
    repeat (4) @(negedge clk);
  endtask

  // setup of block 0, which the port shows SETUP_TO_OFFER cycles later as its first run
  function automatic longint setup_of(int index);
    return offer_at[4*index] - SETUP_TO_OFFER;
  endfunction

  function automatic int rows_in(int first, int last);
    int rows;
    rows = 0;
    for (int f = first; f <= last; f++) rows += frames[f].height_mbs;
    return rows;
  endfunction

  function automatic void check_budget(int f, int group_first, int group_last);
    frame_t frame;
    longint measured;
    longint total;
    longint longest;
    int     count;
    frame = frames[f];
    if (frame.budget == "-") return;
    measured = 0;
    total    = 0;
    longest  = 0;
    count    = 0;
    for (int index = frame.first + frame.low; index <= frame.first + frame.high; index++) begin
      mb_t    mb;
      longint value;
      bit     has_next;
      mb       = mbs[index];
      has_next = index + 1 < frame.first + frame.count;
      case (frame.budget)
        // both counted as the throughput report counts them, from the later of the previous
        // record and the macroblock's own transfer
        "first": if (index == group_first) measured = loop_time[index];
        "last":  if (index == group_last) measured = loop_time[index];
        "alone": begin
          if (!mb.i16 && !mb.reduced && commit_at[4*index+3] - setup_of(index) > measured) begin
            measured = commit_at[4*index+3] - setup_of(index);
          end
        end
        "interlace": begin
          // two macroblocks share their round trips, so the figure holds for their average
          if (index != group_first && index != group_last) begin
            total += loop_time[index];
            count++;
            if (loop_time[index] > longest) longest = loop_time[index];
            if ((mb.last_in_slice || mb.x == frame.width_mbs - 1 || index == frame.first + frame.count - 1)
                && index + 1 != group_last) begin
              value = (loop_time[index] + loop_time[index+1] + 1) / 2;
              if (value > measured) measured = value;
            end
          end
        end
        "trip": begin
          if (!mb.i16 && !mb.reduced) begin
            for (int b = 0; b < 3; b++) begin
              value = offer_at[4*index+b+1] - offer_at[4*index+b];
              if (value > measured) measured = value;
            end
          end
        end
        "next0", "next16": begin
          // from the commit that let the intra 16x16 macroblock start to the one that lets the next start
          if ((mb.i16 || mb.reduced) && index > frame.first && has_next
              && (frame.budget == "next16") == (mbs[index+1].i16 || mbs[index+1].reduced)) begin
            value = commit_at[4*index+(frame.budget=="next16"?3 : 1)] - commit_at[4*index-1];
            if (value > measured) measured = value;
          end
        end
        "pair": begin
          // the first macroblock after an empty loop has a row of its own
          if ((mb.i16 || mb.reduced) && index != group_first && has_next && !mbs[index+1].i16
              && !mbs[index+1].reduced) begin
            value = loop_time[index] + loop_time[index+1];
            if (value > measured) measured = value;
          end
        end
        default: $fatal(1, "%s: unknown budget row %s", frame.name, frame.budget);
      endcase
    end
    if (frame.budget == "interlace") begin
      if (count && (total + count - 1) / count > measured) measured = (total + count - 1) / count;
      $display("interlace %s: longest single macroblock %0d cycles", frame.name, longest);
    end
    budget_rows++;
    if (measured > 0 && measured <= frame.limit) budget_met++;
    $display("budget %s %s: %0d cycles, at most %0d: %s", frame.name, frame.budget, measured,
             frame.limit, measured > 0 && measured <= frame.limit ? "met" : "MISSED");
  endfunction

  // a frame of intra 8x8 macroblocks must not wait for (k-1).3 before issuing k.0
  function automatic void check_issue_order(int f);
    frame_t frame;
    frame = frames[f];
    if (frame.width_mbs < 3) return;
    for (int index = frame.first; index < frame.first + frame.count; index++) begin
      if (mbs[index].i16 || mbs[index].reduced) return;
    end
    for (int index = frame.first + 1; index < frame.first + frame.count; index++) begin
      if (offer_at[4*index] >= commit_at[4*index-1]) begin
        schedule_error($sformatf(
                       "%s macroblock %0d block 0 entered alr_rec in cycle %0d, after block 3 of the macroblock before committed in cycle %0d",
                       frame.name,
                       mbs[index].addr,
                       offer_at[4*index],
                       commit_at[4*index-1]
                       ));

      end
    end
    order_frames++;
  endfunction

  initial begin
    int    seed;
    string point;
    seed            = $urandom(11);
    errors          = 0;
    wins            = '{default: 0};
    restarts        = 0;
    first_dropped   = 0;
    abort_restarts  = 0;
    cycle           = 0;
    last_progress   = 0;
    row_slot_next   = 0;
    infos_seen      = 0;
    infos_total     = 0;
    reduced_total   = 0;
    progress_max    = 0;
    budget_rows     = 0;
    schedule_errors = 0;
    budget_met      = 0;
    order_frames    = 0;
    probability     = $test$plusargs("probability");
    trace_runs      = $test$plusargs("trace_runs");
    recon_checked   = 0;
    commits_seen    = 0;
    stalls          = 1'b0;
    jobs            = '0;
    rst_n           = 1'b0;
    flush           = 1'b0;
    mb_valid        = 1'b0;
    load_vectors();
    type_changes = 0;
    foreach (mbs[k]) begin
      if (k > 0 && mbs[k].frame == mbs[k-1].frame && mbs[k].i16 != mbs[k-1].i16) type_changes++;
    end
    $display("macroblock type changes between neighbours %0d", type_changes);
    clear_models();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // timing pass without stalls, per macroblock figures
    $display(
        "frame            qp  mbs  cycles  max  fd on   rec on  loop avg  loop max  fd/mb  rec/mb");
    fd_enabled        = 0;
    rec_enabled       = 0;
    last_commit_cycle = 0;
    block_total       = 0;
    block_count       = 0;
    block_max         = 0;
    for (int f = 0; f < frames.size(); f++) begin
      longint start;
      longint fd_start;
      longint rec_start;
      int     last;
      int     count;
      if (frames[f].run == "stream") continue;
      last  = f;
      count = frames[f].count;
      while (last + 1 < frames.size() && frames[last+1].run == "chain") begin
        last++;
        count += frames[last].count;
      end
      start      = cycle;
      fd_start   = fd_enabled;
      rec_start  = rec_enabled;
      loop_max   = 0;
      info_frame = 0;
      info_max   = 0;
      run_group(f, last);
      drain();
      if (releases_seen != rows_in(f, last)) begin
        $error("%s released %0d rows of %0d", frames[f].name, releases_seen, rows_in(f, last));
        errors++;
      end
      for (int g = f; g <= last; g++) begin
        check_budget(g, frames[f].first, frames[last].first + frames[last].count - 1);
        if (probability) check_issue_order(g);
      end

      // loop time as the throughput report counts it: between records, first one excluded
      $display("%-16s %2d  %3d  %6.1f  %3d  %6.1f  %6.1f  %8.1f  %8d  %5.1f  %6.1f",
               frames[f].name, frames[f].qp, count, real'(cycle - start) / count, loop_max,
               real'(fd_enabled - fd_start) / count, real'(rec_enabled - rec_start) / count,
               real'(info_last - info_first) / (info_frame - 1), info_max,
               real'(fd_at_last - fd_at_first) / (info_frame - 1),
               real'(rec_at_last - rec_at_first) / (info_frame - 1));
      f = last;
    end
    $display("intra 8x8 block from setup to commit: average %0.1f, max %0d cycles",
             real'(block_total) / block_count, block_max);
    $display("macroblock from open to its last coefficient word: max %0d cycles", progress_max);
    $display("macroblock from open to its last commit report: max %0d cycles", mb_age_max);

    // every frame in one stream, with stalls, a flush and a reset in mid-macroblock
    flush_frame = 3;
    flush_mb    = 2;
    reset_frame = 8;
    reset_mb    = 5;
    if ($value$plusargs("flush_at=%s", point))
      void'($sscanf(point, "%d:%d", flush_frame, flush_mb));
    if ($value$plusargs("reset_at=%s", point))
      void'($sscanf(point, "%d:%d", reset_frame, reset_mb));
    stalls = 1'b1;
    do_reset(1'b1);
    stream_seq = 0;
    run_frames(flush_frame, flush_mb, 1'b0);
    drain();
    run_frames(reset_frame, reset_mb, 1'b1);
    drain();
    $display("macroblocks checked %0d, top-line commits %0d", infos_total, commits_seen);
    if (probability) begin
      $display(
          "intra 8x8 frames with every k.0 issued before (k-1).3 committed: %0d, budget rows met %0d of %0d",
          order_frames, budget_met, budget_rows);
      $display("schedule faults %0d", schedule_errors);
      if (budget_met != budget_rows) errors++;
    end
    $display("blocks won by candidate 1 to 4: %0d %0d %0d %0d, runs of later candidates %0d",
             wins[0], wins[1], wins[2], wins[3], restarts);
    $display("blocks committed without a run of candidate 0: %0d", first_dropped);
    $display("reduced macroblocks checked %0d", reduced_total);
    $display("macroblock reconstructions checked %0d", recon_checked);
    if (recon_checked != infos_total) begin
      $error("%0d reconstructions checked for %0d records", recon_checked, infos_total);
      errors++;
    end
    if (reduced_total == 0) begin
      $error("no reduced macroblock was checked");
      errors++;
    end
    for (int rank = 0; rank < 4; rank++) begin
      if (wins[rank] == 0) begin
        $error("no block was won by candidate %0d", rank + 1);
        errors++;
      end
    end
    if (abort_restarts != 2) begin
      $error("%0d of the 2 aborts met a later candidate", abort_restarts);
      errors++;
    end
    if (type_changes == 0) begin
      $error("no frame alternates macroblock types");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // blocks that a block reads, as macroblock index times 4 plus block
  function automatic void block_reads(int index, int b, ref int keys[$]);
    bit left;
    left = mbs[index].avail[0] && index > frames[mbs[index].frame].first;
    keys.delete();
    if (mbs[index].i16 || mbs[index].reduced) begin
      if (left) keys = '{4 * index - 3, 4 * index - 1};
      return;
    end
    case (b)
      0: if (left) keys = '{4 * index - 3};
      1: keys = '{4 * index};
      2: begin
        keys = '{4 * index, 4 * index + 1};
        if (left) keys = '{4 * index, 4 * index + 1, 4 * index - 3, 4 * index - 1};
      end
      default: keys = '{4 * index, 4 * index + 1, 4 * index + 2};
    endcase
  endfunction

  // a run carries a prediction, so its block must have been set up after the blocks it reads
  always @(posedge clk) begin
    if (rst_n && !flush && blk_valid && blk_ready && blk.op == REC_RUN) begin
      int index;
      int keys  [$];
      index = slot_owner(int'(blk.slot));
      if (index >= 0) begin
        block_reads(index, int'(blk.blk), keys);
        foreach (keys[k]) begin
          if (!commit_at.exists(keys[k])) begin
            $error("%s entered alr_rec before macroblock %0d block %0d was reported committed",
                   block_name(index, int'(blk.blk)), mbs[keys[k]/4].addr, keys[k] % 4);
            errors++;
          end
        end
      end
    end
  end

  // the decision of a block always reaches reconstruction before its first run leaves the pipeline
  a_decided_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    u_rec.out_valid_r && !u_rec.superseded |-> u_rec.decided)
  else $error("reconstruction waited on an undecided block");

  // every macroblock the scheduler opens commits its four blocks within MB_BOUND cycles, the
  // bound of the fd_sched proof
  always @(posedge clk) begin
    if (!rst_n || flush || stalls) begin
      mb_live <= '0;
    end else begin
      for (int tag = 0; tag < 4; tag++) begin
        logic [3:0] done_now;
        done_now = mb_done[tag];
        if (done_valid && done.commit && (int'(done.tag) == tag)) done_now[done.blk] = 1'b1;
        if (u_fd.u_sched.o_open && (int'(u_fd.u_sched.o_open_tag) == tag)) begin
          mb_live[tag] <= 1'b1;
          mb_done[tag] <= '0;
          mb_age[tag]  <= '0;
        end else if (mb_live[tag]) begin
          mb_done[tag] <= done_now;
          mb_age[tag]  <= (mb_age[tag] == '1) ? mb_age[tag] : mb_age[tag] + 1'b1;
          if (done_now == 4'hf) begin
            mb_live[tag] <= 1'b0;
            if (int'(mb_age[tag]) + 1 > mb_age_max) mb_age_max <= int'(mb_age[tag]) + 1;
          end
        end
      end
    end
  end

  for (genvar tag = 0; tag < 4; tag++) begin : g_mb_bound
    a_loop_mb_bound :
    assert property (@(posedge clk) disable iff (!rst_n || flush || stalls)
      mb_live[tag] |-> mb_age[tag] <= 10'(MB_BOUND))
    else $error("macroblock of tag %0d open for more than %0d cycles", tag, MB_BOUND);
  end

  // frames from a clean state, back to back, so the timing of every group is its own
  task automatic run_group(int first, int last);
    int row_slot;
    do_reset(1'b0);
    last_commit_cycle = 0;
    for (int f = first; f <= last; f++) begin
      frame_t frame;
      frame                        = frames[f];
      jobs[f%JOB_SLOTS].width_mbs  = MB_X_W'(frame.width_mbs);
      jobs[f%JOB_SLOTS].height_mbs = MB_Y_W'(frame.height_mbs);
      jobs[f%JOB_SLOTS].frame_mbs  = MB_ADDR_W'(frame.count);
      seq_frame[f-first]           = f;
      for (int n = 0; n < frame.count; n++) begin
        int index;
        index = frame.first + n;
        if (mbs[index].x == 0) begin
          row_slot            = row_slot_next;
          row_first[row_slot] = index;
          row_slot_next       = (row_slot_next + 1) % ROW_SLOTS_MAX;
        end
        mb_valid = 1'b1;
        mb_in    = descriptor(index, f - first, row_slot);
        accept_order.push_back(index);
        forever begin
          @(posedge clk);
          if (mb_ready) break;
        end
        @(negedge clk);
        mb_valid = 1'b0;
      end
    end
  endtask

endmodule
