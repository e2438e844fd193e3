module alr_chroma_fill
  import alr_pkg::*;
  import alr_chroma_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    output logic                           o_idle,
    output logic                           o_busy,
    input  job_t           [JOB_SLOTS-1:0] i_jobs,
    input  logic                           i_mb_valid,
    output logic                           o_mb_ready,
    input  loop_mb_t                       i_mb,
    output logic                           o_rb_valid,
    input  logic                           i_rb_ready,
    output rowbuf_addr_t                   o_rb_addr,
    input  logic                           i_rb_data_valid,
    input  logic           [   WORD_W-1:0] i_rb_data,
    output logic                           o_row_release,
    output logic                           o_nbr_valid,
    input  logic                           i_nbr_ready,
    output nbr_rd_req_t                    o_nbr_req,
    input  logic                           i_nbr_data_valid,
    input  logic           [   WORD_W-1:0] i_nbr_data,
    output logic                           o_head_valid,
    output chroma_mb_t                     o_head_mb,
    output chroma_source_t                 o_head_source,
    output logic           [   WORD_W-1:0] o_head_top,
    input  logic                           i_head_pop
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned LINE_COUNT_W = 4;

  // entries, one being decided and one being filled
  chroma_source_t                    source_r       [ENTRIES];
  logic           [      WORD_W-1:0] top_r          [ENTRIES];
  chroma_mb_t                        mb_r           [ENTRIES];
  logic           [        QP_W-1:0] qpc_r          [ENTRIES];
  logic           [     ENTRIES-1:0] filled_r;
  logic                              head_r;
  logic                              tail_r;

  // fill of the tail entry
  logic                              filling_r;
  logic           [LINE_COUNT_W-1:0] issued_r;
  logic           [LINE_COUNT_W-1:0] returned_r;
  logic                              top_issued_r;
  logic                              top_returned_r;
  logic           [  ROW_SLOT_W-1:0] row_slot_r;
  nbr_rd_req_t                       nbr_req_r;
  logic                              last_in_row_r;
  logic                              release_r;

  logic                              open;
  logic                              accept;
  logic                              rb_fire;
  logic                              nbr_fire;
  logic                              line_in;
  logic                              top_in;
  logic                              fill_done;
  logic           [      MB_X_W-1:0] width_mbs;
  logic signed    [             4:0] qp_offset;
  logic                              unused_inputs;

  assign open               = i_rst_n && !i_flush;
  assign width_mbs          = i_jobs[i_mb.cd.pos.job].width_mbs;
  assign qp_offset          = i_jobs[i_mb.cd.pos.job].chroma_qp_offset;

  assign o_mb_ready         = open && !filling_r && !filled_r[tail_r];
  assign accept             = i_mb_valid && o_mb_ready;

  assign o_rb_valid         = open && filling_r && (issued_r < LINE_COUNT_W'(SIDE));
  assign o_rb_addr.row_slot = row_slot_r;
  assign o_rb_addr.line     = issued_r;
  assign o_rb_addr.mb_x     = nbr_req_r.col;
  assign rb_fire            = o_rb_valid && i_rb_ready;

  assign o_nbr_valid        = open && filling_r && !top_issued_r;
  assign o_nbr_req          = nbr_req_r;
  assign nbr_fire           = o_nbr_valid && i_nbr_ready;

  assign line_in            = open && filling_r && i_rb_data_valid;
  assign top_in             = open && filling_r && i_nbr_data_valid;
  assign fill_done          = filling_r && (returned_r == LINE_COUNT_W'(SIDE)) && top_returned_r;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      filled_r       <= '0;
      head_r         <= 1'b0;
      tail_r         <= 1'b0;
      filling_r      <= 1'b0;
      issued_r       <= '0;
      returned_r     <= '0;
      top_issued_r   <= 1'b0;
      top_returned_r <= 1'b0;
      release_r      <= 1'b0;
    end else begin
      release_r <= line_in && (returned_r == LINE_COUNT_W'(SIDE - 1)) && last_in_row_r;
      if (accept) begin
        filling_r      <= 1'b1;
        issued_r       <= '0;
        returned_r     <= '0;
        top_issued_r   <= !i_mb.cd.pos.avail_b;
        top_returned_r <= !i_mb.cd.pos.avail_b;
      end else begin
        if (rb_fire) begin
          issued_r <= issued_r + 1'b1;
        end
        if (line_in) begin
          returned_r <= returned_r + 1'b1;
        end
        if (nbr_fire) begin
          top_issued_r <= 1'b1;
        end
        if (top_in) begin
          top_returned_r <= 1'b1;
        end
        if (fill_done) begin
          filling_r <= 1'b0;
          tail_r    <= !tail_r;
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (fill_done && (tail_r == entry[0])) begin
          filled_r[entry] <= 1'b1;
        end else if (i_head_pop && (head_r == entry[0])) begin
          filled_r[entry] <= 1'b0;
        end
      end
      if (i_head_pop) begin
        head_r <= !head_r;
      end
    end
  end

  // request and descriptor of the entry being filled
  always_ff @(posedge i_clk) begin
    if (accept) begin
      row_slot_r                 <= i_mb.cd.pos.row_slot;
      nbr_req_r.need_seq         <= i_mb.cd.pos.frame_seq;
      nbr_req_r.need_addr        <= i_mb.cd.pos.mb_addr - MB_ADDR_W'(width_mbs);
      nbr_req_r.col              <= i_mb.cd.pos.mb_x;
      last_in_row_r              <= i_mb.cd.pos.last_in_row;
      mb_r[tail_r].frame_seq     <= i_mb.cd.pos.frame_seq;
      mb_r[tail_r].mb_addr       <= i_mb.cd.pos.mb_addr;
      mb_r[tail_r].mb_x          <= i_mb.cd.pos.mb_x;
      mb_r[tail_r].last_in_frame <= i_mb.cd.pos.last_in_frame;
      mb_r[tail_r].avail_a       <= i_mb.cd.pos.avail_a;
      mb_r[tail_r].avail_b       <= i_mb.cd.pos.avail_b;
      mb_r[tail_r].avail_d       <= i_mb.cd.pos.avail_d;
      mb_r[tail_r].reduced       <= i_mb.reduced;
      qpc_r[tail_r]              <= chroma_qp(i_mb.qp, qp_offset);
    end
    if (line_in) begin
      source_r[tail_r][returned_r[2:0]] <= i_rb_data;
    end
    if (top_in) begin
      top_r[tail_r] <= i_nbr_data;
    end
  end

  assign o_row_release = release_r;

  // head entry
  always_comb begin
    o_head_valid                         = filled_r[head_r];
    o_head_mb                            = mb_r[head_r];
    {o_head_mb.qp_rem, o_head_mb.qp_div} = qp_split(qpc_r[head_r]);
    o_head_source                        = source_r[head_r];
    o_head_top                           = top_r[head_r];
  end

  assign o_busy = accept || rb_fire || line_in || nbr_fire || top_in || fill_done || release_r;
  assign o_idle = !filling_r && (filled_r == '0) && !release_r;

  // the job table and descriptor carry fields for other units
  assign unused_inputs = ^{i_jobs, i_mb};

`ifndef SYNTHESIS
  a_line_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rb_data_valid |-> filling_r && (returned_r < issued_r))
  else $error("row buffer data without a request");

  a_top_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_nbr_data_valid |-> filling_r && top_issued_r && !top_returned_r)
  else $error("top line data without a request");

  a_rb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_rb_valid && !i_rb_ready |=> o_rb_valid && $stable(
      o_rb_addr
  ))
  else $error("row buffer request changed while waiting");

  a_nbr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_nbr_valid && !i_nbr_ready |=> o_nbr_valid && $stable(
      o_nbr_req
  ))
  else $error("top line request changed while waiting");

  a_pop_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_head_pop |-> o_head_valid)
  else $error("pop of an empty entry");

  a_mb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_mb_valid && !o_mb_ready |=> i_mb_valid && $stable(
      i_mb
  ))
  else $error("descriptor changed while waiting");
`endif

endmodule
