module alr_cd_load
  import alr_pkg::*;
  import alr_cd_pkg::*;
(
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_flush,
    input  job_t         [JOB_SLOTS-1:0]                            i_jobs,
    input  logic                                                    i_row_valid,
    output logic                                                    o_row_ready,
    input  row_token_t                                              i_row_token,
    output logic                                                    o_rb_valid,
    input  logic                                                    i_rb_ready,
    output rowbuf_addr_t                                            o_rb_addr,
    input  logic                                                    i_rb_data_valid,
    input  logic         [   WORD_W-1:0]                            i_rb_data,
    output logic                                                    o_row_release,
    output logic                                                    o_nbr_valid,
    input  logic                                                    i_nbr_ready,
    output nbr_rd_req_t                                             o_nbr_req,
    input  logic                                                    i_nbr_data_valid,
    input  logic         [   WORD_W-1:0]                            i_nbr_data,
    input  logic         [   HALVES-1:0]                            i_half_release,
    output logic         [   HALVES-1:0]                            o_half_loaded,
    output mb_src_t      [   HALVES-1:0]                            o_src,
    output line_t        [   HALVES-1:0]                            o_left,
    output line_t        [   HALVES-1:0]                            o_top,
    output line_t        [   HALVES-1:0]                            o_next,
    output pix_t         [   HALVES-1:0]                            o_corner,
    output mb_pos_t      [   HALVES-1:0]                            o_pos,
    output logic         [   HALVES-1:0][BLOCKS-1:0][BLK_SUM_W-1:0] o_blk_sum,
    output logic                                                    o_idle,
    output logic                                                    o_busy
);

  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;

  // row being walked
  logic                        row_held_r;
  row_token_t                  row_r;
  logic       [    MB_X_W-1:0] mb_x_r;
  logic       [ MB_ADDR_W-1:0] addr_r;
  logic       [ MB_ADDR_W-1:0] slice_pos_r;

  // macroblock being loaded
  logic                        active_r;
  logic                        half_r;
  logic       [LINE_CNT_W-1:0] request_line_r;
  logic       [LINE_CNT_W-1:0] arrival_line_r;
  logic                        want_top_r;
  logic                        want_next_r;
  logic                        top_pending_r;
  logic       [           1:0] nbr_outstanding_r;
  logic       [ MB_ADDR_W-1:0] need_top_r;
  logic       [ MB_ADDR_W-1:0] need_next_r;
  logic       [    MB_X_W-1:0] next_col_r;
  logic       [    HALVES-1:0] loaded_r;
  logic                        release_r;

  // block sums of the arriving lines
  logic                        sum_valid_r;
  logic                        sum_bottom_r;
  logic       [ ROW_SUM_W-1:0] sum_left_r;
  logic       [ ROW_SUM_W-1:0] sum_right_r;

  // storage
  mb_src_t                     src_r             [HALVES];
  line_t                       left_r            [HALVES];
  line_t                       top_r             [HALVES];
  line_t                       next_r            [HALVES];
  pix_t                        corner_r          [HALVES];
  mb_pos_t                     pos_r             [HALVES];
  logic       [ BLK_SUM_W-1:0] blk_sum_r         [HALVES] [BLOCKS];

  logic       [    MB_X_W-1:0] width_mbs;
  logic       [ MB_ADDR_W-1:0] slice_mbs;
  logic                        frame_start;
  logic       [ MB_ADDR_W-1:0] mb_addr;
  logic       [ MB_ADDR_W-1:0] slice_pos;
  logic       [ MB_ADDR_W-1:0] width;
  logic                        row_end;
  mb_pos_t                     pos;
  logic                        start;
  logic                        done;
  logic                        rb_fire;
  logic                        rb_take;
  logic                        nbr_fire;
  logic                        nbr_take;
  line_t                       rb_line;
  line_t                       nbr_line;
  logic       [ ROW_SUM_W-1:0] line_left_sum;
  logic       [ ROW_SUM_W-1:0] line_right_sum;

  // position of the next macroblock
  assign width_mbs   = i_jobs[row_r.job].width_mbs;
  assign slice_mbs   = i_jobs[row_r.job].slice_mbs;
  assign width       = MB_ADDR_W'(width_mbs);
  assign frame_start = (row_r.mb_y == '0) && (mb_x_r == '0);
  assign mb_addr     = frame_start ? '0 : addr_r;
  assign slice_pos   = frame_start ? '0 : slice_pos_r;
  assign row_end     = (mb_x_r == width_mbs - 1'b1);

  always_comb begin
    pos                = '0;
    pos.job            = row_r.job;
    pos.frame_seq      = row_r.frame_seq;
    pos.mb_x           = mb_x_r;
    pos.mb_y           = row_r.mb_y;
    pos.mb_addr        = mb_addr;
    pos.row_slot       = row_r.row_slot;
    pos.first_in_slice = (slice_pos == '0);
    pos.last_in_row    = row_end;
    pos.last_in_frame  = row_end && row_r.last_row;
    pos.last_in_slice  = (slice_pos == slice_mbs - 1'b1) || pos.last_in_frame;
    pos.avail_a        = (mb_x_r != '0) && (slice_pos != '0);
    pos.avail_b        = (slice_pos >= width);
    pos.avail_c        = !row_end && (slice_pos >= width - 1'b1);
    pos.avail_d        = (mb_x_r != '0) && (slice_pos > width);
  end

  // handshakes
  assign o_row_ready = i_rst_n && !i_flush && !row_held_r;
  assign start = row_held_r && !active_r && !loaded_r[half_r] && !i_flush;
  assign o_rb_valid = i_rst_n && active_r && !request_line_r[LINE_CNT_W-1];
  assign rb_fire = o_rb_valid && i_rb_ready;
  assign rb_take = i_rb_data_valid && active_r && !arrival_line_r[LINE_CNT_W-1];
  assign o_nbr_valid = i_rst_n && active_r && (want_top_r || want_next_r);
  assign nbr_fire = o_nbr_valid && i_nbr_ready;
  assign nbr_take = i_nbr_data_valid && (nbr_outstanding_r != '0);
  assign done        = active_r && arrival_line_r[LINE_CNT_W-1] && !sum_valid_r && !want_top_r
                       && !want_next_r && (nbr_outstanding_r == '0);

  always_comb begin
    o_rb_addr          = '0;
    o_rb_addr.row_slot = pos_r[half_r].row_slot;
    o_rb_addr.line     = request_line_r[3:0];
    o_rb_addr.mb_x     = pos_r[half_r].mb_x;
  end

  always_comb begin
    o_nbr_req           = '0;
    o_nbr_req.need_seq  = pos_r[half_r].frame_seq;
    o_nbr_req.need_addr = want_top_r ? need_top_r : need_next_r;
    o_nbr_req.col       = want_top_r ? pos_r[half_r].mb_x : next_col_r;
  end

  assign rb_line  = line_t'(i_rb_data);
  assign nbr_line = line_t'(i_nbr_data);

  // row walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_held_r  <= 1'b0;
      mb_x_r      <= '0;
      addr_r      <= '0;
      slice_pos_r <= '0;
    end else begin
      if (i_row_valid && o_row_ready) begin
        row_held_r <= 1'b1;
      end
      if (start) begin
        addr_r <= mb_addr + 1'b1;
        if (pos.last_in_slice) begin
          slice_pos_r <= '0;
        end else begin
          slice_pos_r <= slice_pos + 1'b1;
        end
        if (row_end) begin
          row_held_r <= 1'b0;
          mb_x_r     <= '0;
        end else begin
          mb_x_r <= mb_x_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid && o_row_ready) begin
      row_r <= i_row_token;
    end
  end

  // load control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r          <= 1'b0;
      half_r            <= 1'b0;
      request_line_r    <= '0;
      arrival_line_r    <= '0;
      want_top_r        <= 1'b0;
      want_next_r       <= 1'b0;
      top_pending_r     <= 1'b0;
      nbr_outstanding_r <= '0;
      loaded_r          <= '0;
      release_r         <= 1'b0;
      sum_valid_r       <= 1'b0;
    end else begin
      release_r   <= 1'b0;
      sum_valid_r <= rb_take;
      loaded_r    <= loaded_r & ~i_half_release;

      if (start) begin
        active_r       <= 1'b1;
        request_line_r <= '0;
        arrival_line_r <= '0;
        want_top_r     <= pos.avail_b && (mb_x_r == '0);
        want_next_r    <= pos.avail_c;
      end

      if (rb_fire) begin
        request_line_r <= request_line_r + 1'b1;
      end
      if (rb_take) begin
        arrival_line_r <= arrival_line_r + 1'b1;
      end

      if (nbr_fire) begin
        if (want_top_r) begin
          want_top_r    <= 1'b0;
          top_pending_r <= 1'b1;
        end else begin
          want_next_r <= 1'b0;
        end
      end
      if (nbr_take && top_pending_r) begin
        top_pending_r <= 1'b0;
      end
      if (nbr_fire && !nbr_take) begin
        nbr_outstanding_r <= nbr_outstanding_r + 1'b1;
      end else if (nbr_take && !nbr_fire) begin
        nbr_outstanding_r <= nbr_outstanding_r - 1'b1;
      end

      if (done) begin
        active_r         <= 1'b0;
        half_r           <= !half_r;
        loaded_r[half_r] <= 1'b1;
        release_r        <= pos_r[half_r].last_in_row;
      end
    end
  end

  // the left column, top word and corner come from the previous macroblock in the other half.
  // the corner is kept in a register because its top-line column may be rewritten as soon as
  // macroblock x of this row commits.
  always_ff @(posedge i_clk) begin
    if (start) begin
      pos_r[half_r]    <= pos;
      need_top_r       <= mb_addr - width;
      need_next_r      <= mb_addr - width + 1'b1;
      next_col_r       <= mb_x_r + 1'b1;
      top_r[half_r]    <= next_r[!half_r];
      corner_r[half_r] <= top_r[!half_r][LINE_BYTES-1];
      for (int line = 0; line < MB_LINES; line++) begin
        left_r[half_r][line] <= src_r[!half_r][line][LINE_BYTES-1];
      end
    end
    if (nbr_take) begin
      if (top_pending_r) begin
        top_r[half_r] <= nbr_line;
      end else begin
        next_r[half_r] <= nbr_line;
      end
    end
  end

  // source lines
  always_ff @(posedge i_clk) begin
    if (rb_take) begin
      src_r[half_r][arrival_line_r[3:0]] <= rb_line;
    end
  end

  always_comb begin
    line_left_sum  = '0;
    line_right_sum = '0;
    for (int i = 0; i < HALF_BYTES; i++) begin
      line_left_sum  = line_left_sum + ROW_SUM_W'(rb_line[i]);
      line_right_sum = line_right_sum + ROW_SUM_W'(rb_line[HALF_BYTES+i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_take) begin
      sum_bottom_r <= arrival_line_r[3];
      sum_left_r   <= line_left_sum;
      sum_right_r  <= line_right_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      for (int blk = 0; blk < BLOCKS; blk++) begin
        blk_sum_r[half_r][blk] <= '0;
      end
    end else if (sum_valid_r) begin
      blk_sum_r[half_r][{
        sum_bottom_r, 1'b0
      }] <= blk_sum_r[half_r][{sum_bottom_r, 1'b0}] + BLK_SUM_W'(sum_left_r);
      blk_sum_r[half_r][{
        sum_bottom_r, 1'b1
      }] <= blk_sum_r[half_r][{sum_bottom_r, 1'b1}] + BLK_SUM_W'(sum_right_r);
    end
  end

  assign o_row_release = release_r;
  assign o_half_loaded = loaded_r;
  assign o_idle = !(row_held_r || active_r || (loaded_r != '0) || release_r || sum_valid_r);

  // a held row, a loaded half or a waiting read needs no clock. release_r needs none either,
  // because its cycle is the one in which alr_cd_mbprep starts on the half just loaded.
  assign o_busy        = (i_row_valid && o_row_ready) || start || rb_fire || rb_take || nbr_fire
                         || nbr_take || sum_valid_r || done;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      o_src[h]    = src_r[h];
      o_left[h]   = left_r[h];
      o_top[h]    = top_r[h];
      o_next[h]   = next_r[h];
      o_corner[h] = corner_r[h];
      o_pos[h]    = pos_r[h];
      for (int blk = 0; blk < BLOCKS; blk++) begin
        o_blk_sum[h][blk] = blk_sum_r[h][blk];
      end
    end
  end

`ifndef SYNTHESIS
  logic [ROW_SLOTS_MAX-1:0] slot_held_r;
  logic [ROW_SLOTS_MAX-1:0] slot_accept;
  logic [ROW_SLOTS_MAX-1:0] slot_release;

  always_comb begin
    slot_accept  = '0;
    slot_release = '0;
    if (i_row_valid && o_row_ready) begin
      slot_accept[i_row_token.row_slot] = 1'b1;
    end
    if (o_row_release) begin
      slot_release[pos_r[!half_r].row_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_held_r <= '0;
    end else begin
      slot_held_r <= (slot_held_r & ~slot_release) | slot_accept;
    end
  end

  a_rb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_rb_valid && !i_rb_ready |=> o_rb_valid && $stable(
      o_rb_addr
  ))
  else $error("row buffer request changed while stalled");

  a_nbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_nbr_valid && !i_nbr_ready |=> o_nbr_valid && $stable(
      o_nbr_req
  ))
  else $error("top line request changed while stalled");

  a_read_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_rb_valid |-> slot_held_r[o_rb_addr.row_slot])
  else $error("row slot %0d read while not held", o_rb_addr.row_slot);

  a_release_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_row_release |-> slot_held_r[pos_r[!half_r].row_slot])
  else $error("row slot released twice");

  a_accept_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_row_valid && o_row_ready |-> !slot_held_r[i_row_token.row_slot])
  else $error("row slot %0d offered while still held", i_row_token.row_slot);

  a_rb_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    rb_take |-> (arrival_line_r < request_line_r))
  else $error("row buffer data without a request");

  a_nbr_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) nbr_outstanding_r <= 2'd2)
  else $error("more than two top line reads outstanding");

  a_load_into_free_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) start |-> !loaded_r[half_r])
  else $error("load into a half still in use");
`endif

endmodule
