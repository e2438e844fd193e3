module alr_fetch_ctl
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH  = 7680,
    localparam int unsigned MAX_MBS    = MAX_WIDTH / LINE_BYTES,
    localparam int unsigned RING_WORDS = 2 * MAX_MBS,
    localparam int unsigned ACC_W      = $clog2(RING_WORDS + MAX_MBS + 1),
    localparam int unsigned COUNT_W    = ROW_SLOT_W + 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    output logic o_idle,
    output logic o_busy,

    // frames
    input  job_t       [JOB_SLOTS-1:0] i_jobs,
    input  logic                       i_start_valid,
    output logic                       o_start_ready,
    input  frame_tag_t                 i_start_frame,

    // lines to the burst engine
    output logic      o_line_valid,
    input  logic      i_line_ready,
    output line_req_t o_line,

    // rows completed in the row buffer
    input logic                  i_fill_valid,
    input logic [ROW_SLOT_W-1:0] i_fill_slot,

    // tokens and releases
    output logic                     o_row_valid,
    input  logic                     i_row_ready,
    output row_token_t               o_row_token,
    input  logic       [CLIENTS-1:0] i_release,

    // slot layout and ownership
    output logic [ROW_SLOTS_MAX-1:0][        POS_W-1:0] o_slot_pos,
    output logic [      CLIENTS-1:0][ROW_SLOTS_MAX-1:0] o_held,
    output logic [       MB_X_W-1:0]                    o_layout_mbs
);

  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic [FRAME_SEQ_W-1:0] frame_seq;
    logic [MB_Y_W-1:0]      mb_y;
    logic                   last_row;
  } row_meta_t;

  ctl_state_e                                        state_r;

  // frame being fetched
  frame_tag_t                                        tag_r;
  logic       [       MB_X_W-1:0]                    width_mbs_r;
  logic       [       MB_Y_W-1:0]                    height_mbs_r;
  logic       [       BYTE_W-1:0]                    last_bytes_r;
  logic       [     STRIDE_W-1:0]                    luma_stride_r;
  logic       [     STRIDE_W-1:0]                    chroma_stride_r;
  logic       [       ADDR_W-1:0]                    luma_addr_r;
  logic       [       ADDR_W-1:0]                    chroma_addr_r;
  logic       [        DIM_W-1:0]                    luma_left_r;
  logic       [        DIM_W-1:0]                    chroma_left_r;
  logic       [       MB_Y_W-1:0]                    mb_y_r;
  logic       [       LINE_W-1:0]                    line_r;
  logic       [   ROW_SLOT_W-1:0]                    cur_slot_r;

  // slot layout
  logic                                              layout_valid_r;
  logic       [       MB_X_W-1:0]                    layout_mbs_r;
  logic       [      COUNT_W-1:0]                    slot_count_r;
  logic       [   ROW_SLOT_W-1:0]                    layout_index_r;
  logic       [        ACC_W-1:0]                    layout_acc_r;
  logic       [ROW_SLOTS_MAX-1:0][        POS_W-1:0] slot_pos_r;

  // slot ring
  logic       [   ROW_SLOT_W-1:0]                    alloc_ptr_r;
  logic       [   ROW_SLOT_W-1:0]                    token_ptr_r;
  logic       [      CLIENTS-1:0][   ROW_SLOT_W-1:0] release_ptr_r;
  logic       [ROW_SLOTS_MAX-1:0]                    filling_r;
  logic       [ROW_SLOTS_MAX-1:0]                    filled_r;
  logic       [      CLIENTS-1:0][ROW_SLOTS_MAX-1:0] held_r;
  row_meta_t  [ROW_SLOTS_MAX-1:0]                    meta_r;

  job_t                                              job;
  logic                                              start;
  logic       [ROW_SLOTS_MAX-1:0]                    slot_free;
  logic                                              all_free;
  logic                                              layout_fits;
  logic                                              layout_done;
  logic                                              alloc;
  logic                                              line_take;
  logic                                              line_luma;
  logic                                              last_line;
  logic                                              last_row;
  logic                                              token_take;

  function automatic logic [ROW_SLOT_W-1:0] ring_next(input logic [ROW_SLOT_W-1:0] slot,
                                                      input logic [COUNT_W-1:0] count);
    return (COUNT_W'(slot) == count - 1'b1) ? '0 : slot + 1'b1;
  endfunction

  assign job           = i_jobs[i_start_frame.job];
  assign o_start_ready = (state_r == CTL_IDLE) && !i_flush && i_rst_n;
  assign start         = i_start_valid && o_start_ready;

  // rate control and coding fields of the job are not used here
  logic unused_job;
  assign unused_job = ^job;

  always_comb begin
    for (int s = 0; s < ROW_SLOTS_MAX; s++) begin
      slot_free[s] = !filling_r[s] && !filled_r[s] && !held_r[CLIENT_CD][s]
                  && !held_r[CLIENT_FD][s] && !held_r[CLIENT_CHROMA][s];
    end
  end

  assign all_free    = &slot_free;
  assign layout_fits = (layout_acc_r + ACC_W'(width_mbs_r)) <= ACC_W'(RING_WORDS);
  assign layout_done = !layout_fits || (layout_index_r == ROW_SLOT_W'(ROW_SLOTS_MAX - 1));
  assign alloc       = (state_r == CTL_SLOT) && slot_free[alloc_ptr_r];
  assign line_luma   = !line_r[LINE_W-1];
  assign last_line   = (line_r == LINE_W'(ROW_LINES - 1));
  assign last_row    = (mb_y_r == height_mbs_r - 1'b1);
  assign line_take   = o_line_valid && i_line_ready;
  assign token_take  = o_row_valid && i_row_ready;

  // frame sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= CTL_IDLE;
    end else begin
      unique case (state_r)
        CTL_IDLE: begin
          if (start) begin
            if (layout_valid_r && (layout_mbs_r == job.width_mbs)) begin
              state_r <= CTL_SLOT;
            end else begin
              state_r <= CTL_DRAIN;
            end
          end
        end
        CTL_DRAIN: begin
          if (all_free) begin
            state_r <= CTL_LAYOUT;
          end
        end
        CTL_LAYOUT: begin
          if (layout_done) begin
            state_r <= CTL_SLOT;
          end
        end
        CTL_SLOT: begin
          if (alloc) begin
            state_r <= CTL_LINES;
          end
        end
        CTL_LINES: begin
          if (line_take && last_line) begin
            state_r <= last_row ? CTL_IDLE : CTL_SLOT;
          end
        end
        default: state_r <= CTL_IDLE;
      endcase
    end
  end

  // frame parameters and line walk
  always_ff @(posedge i_clk) begin
    if (start) begin
      tag_r           <= i_start_frame;
      width_mbs_r     <= job.width_mbs;
      height_mbs_r    <= job.height_mbs;
      last_bytes_r    <= job.width[BYTE_W-1:0];
      luma_stride_r   <= job.luma_stride;
      chroma_stride_r <= job.chroma_stride;
      luma_addr_r     <= job.luma_addr;
      chroma_addr_r   <= job.chroma_addr;
      luma_left_r     <= job.height;
      chroma_left_r   <= job.height >> 1;
      mb_y_r          <= '0;
    end else begin
      if (alloc) begin
        cur_slot_r <= alloc_ptr_r;
      end
      if (line_take) begin
        // lines below the frame repeat its last line, so the address stops there
        if (line_luma && (luma_left_r > DIM_W'(1))) begin
          luma_addr_r <= luma_addr_r + ADDR_W'(luma_stride_r);
          luma_left_r <= luma_left_r - 1'b1;
        end
        if (!line_luma && (chroma_left_r > DIM_W'(1))) begin
          chroma_addr_r <= chroma_addr_r + ADDR_W'(chroma_stride_r);
          chroma_left_r <= chroma_left_r - 1'b1;
        end
        if (last_line) begin
          mb_y_r <= mb_y_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else if (alloc) begin
      line_r <= '0;
    end else if (line_take) begin
      line_r <= line_r + 1'b1;
    end
  end

  assign o_line_valid      = (state_r == CTL_LINES);
  assign o_line.addr       = line_luma ? luma_addr_r : chroma_addr_r;
  assign o_line.words      = width_mbs_r;
  assign o_line.slot       = cur_slot_r;
  assign o_line.line       = line_r;
  assign o_line.pos        = slot_pos_r[cur_slot_r];
  assign o_line.last_bytes = last_bytes_r;
  assign o_line.row_end    = last_line;

  // slot layout, one slot per cycle to avoid a divider
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      layout_valid_r <= 1'b0;
    end else if ((state_r == CTL_DRAIN) && all_free) begin
      layout_valid_r <= 1'b0;
    end else if ((state_r == CTL_LAYOUT) && layout_done) begin
      layout_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layout_mbs_r   <= '0;
      slot_count_r   <= COUNT_W'(ROW_SLOTS_MAX);
      layout_index_r <= '0;
      layout_acc_r   <= '0;
      slot_pos_r     <= '0;
    end else if ((state_r == CTL_DRAIN) && all_free) begin
      layout_mbs_r   <= width_mbs_r;
      layout_index_r <= '0;
      layout_acc_r   <= '0;
    end else if (state_r == CTL_LAYOUT) begin
      slot_pos_r[layout_index_r] <= POS_W'(layout_acc_r);
      if (layout_fits) begin
        slot_count_r <= COUNT_W'(layout_index_r) + 1'b1;
      end
      layout_acc_r   <= layout_acc_r + ACC_W'(width_mbs_r);
      layout_index_r <= layout_index_r + 1'b1;
    end
  end

  // slot ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      alloc_ptr_r   <= '0;
      token_ptr_r   <= '0;
      release_ptr_r <= '0;
      filling_r     <= '0;
      filled_r      <= '0;
      held_r        <= '0;
    end else if ((state_r == CTL_LAYOUT) && layout_done) begin
      alloc_ptr_r   <= '0;
      token_ptr_r   <= '0;
      release_ptr_r <= '0;
    end else begin
      if (alloc) begin
        filling_r[alloc_ptr_r] <= 1'b1;
        alloc_ptr_r            <= ring_next(alloc_ptr_r, slot_count_r);
      end
      if (i_fill_valid) begin
        filling_r[i_fill_slot] <= 1'b0;
        filled_r[i_fill_slot]  <= 1'b1;
      end
      if (token_take) begin
        filled_r[token_ptr_r] <= 1'b0;
        for (int c = 0; c < CLIENTS; c++) begin
          held_r[c][token_ptr_r] <= 1'b1;
        end
        token_ptr_r <= ring_next(token_ptr_r, slot_count_r);
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (i_release[c]) begin
          held_r[c][release_ptr_r[c]] <= 1'b0;
          release_ptr_r[c]            <= ring_next(release_ptr_r[c], slot_count_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      meta_r[alloc_ptr_r] <= '{
          job: tag_r.job,
          frame_seq: tag_r.frame_seq,
          mb_y: mb_y_r,
          last_row: last_row
      };
    end
  end

  // token of the oldest filled row
  assign o_row_valid = filled_r[token_ptr_r] && i_rst_n;
  assign o_row_token.job = meta_r[token_ptr_r].job;
  assign o_row_token.frame_seq = meta_r[token_ptr_r].frame_seq;
  assign o_row_token.mb_y = meta_r[token_ptr_r].mb_y;
  assign o_row_token.row_slot = token_ptr_r;
  assign o_row_token.last_row = meta_r[token_ptr_r].last_row;

  assign o_slot_pos = slot_pos_r;
  assign o_held = held_r;
  assign o_layout_mbs = layout_mbs_r;

  // status
  assign o_idle = (state_r == CTL_IDLE) && all_free;
  // a line taken by the burst engine wakes the unit through the engine's own busy
  assign o_busy = start || i_flush || i_fill_valid || token_take || (i_release != '0)
               || (state_r == CTL_LAYOUT) || alloc || ((state_r == CTL_DRAIN) && all_free);

`ifndef SYNTHESIS
  a_fill_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fill_valid |-> filling_r[i_fill_slot])
  else $error("row completed in slot %0d, which was not being filled", i_fill_slot);

  a_token_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fill_valid |-> (i_fill_slot == token_ptr_r) || filled_r[token_ptr_r])
  else $error("row completed out of order");

  a_token_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_row_valid && !i_row_ready |=> o_row_valid && $stable(
      o_row_token
  ))
  else $error("row token withdrawn");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_release_checks
    a_release_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_release[c] |-> held_r[c][release_ptr_r[c]])
    else $error("client %0d released slot %0d, which it does not hold", c, release_ptr_r[c]);
  end

  a_slots_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    layout_valid_r |-> (slot_count_r >= COUNT_W'(2)) && (slot_count_r <= COUNT_W'(ROW_SLOTS_MAX)))
  else $error("slot count %0d", slot_count_r);

  a_alloc_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> layout_valid_r && (COUNT_W'(alloc_ptr_r) < slot_count_r))
  else $error("slot %0d allocated outside the ring", alloc_ptr_r);

  a_width_change_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> layout_mbs_r == width_mbs_r)
  else $error("row written with a different slot layout");

  a_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> (job.width_mbs != '0) && (32'(job.width_mbs) <= MAX_MBS) && (job.height != '0))
  else $error("frame wider than the row buffer");
`endif

endmodule
