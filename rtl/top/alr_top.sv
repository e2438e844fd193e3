module alr_top
  import alr_pkg::*;
#(
    parameter int unsigned MAX_WIDTH        = 7680,
    parameter int unsigned READ_OUTSTANDING = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb4 register port
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // axi4 read manager, source frames
    output logic                 o_arvalid,
    input  logic                 i_arready,
    output logic [ AXI_ID_W-1:0] o_arid,
    output logic [   ADDR_W-1:0] o_araddr,
    output logic [AXI_LEN_W-1:0] o_arlen,
    output logic [          2:0] o_arsize,
    output logic [          1:0] o_arburst,
    output logic [          3:0] o_arcache,
    output logic [          2:0] o_arprot,
    input  logic                 i_rvalid,
    output logic                 o_rready,
    input  logic [ AXI_ID_W-1:0] i_rid,
    input  logic [RD_DATA_W-1:0] i_rdata,
    input  logic [          1:0] i_rresp,
    input  logic                 i_rlast,

    // axi4 write manager, bitstream ring
    output logic                   o_awvalid,
    input  logic                   i_awready,
    output logic [   AXI_ID_W-1:0] o_awid,
    output logic [     ADDR_W-1:0] o_awaddr,
    output logic [  AXI_LEN_W-1:0] o_awlen,
    output logic [            2:0] o_awsize,
    output logic [            1:0] o_awburst,
    output logic [            3:0] o_awcache,
    output logic [            2:0] o_awprot,
    output logic                   o_wvalid,
    input  logic                   i_wready,
    output logic [  WR_DATA_W-1:0] o_wdata,
    output logic [WR_DATA_W/8-1:0] o_wstrb,
    output logic                   o_wlast,
    input  logic                   i_bvalid,
    output logic                   o_bready,
    input  logic [   AXI_ID_W-1:0] i_bid,
    input  logic [            1:0] i_bresp
);

  // job queue and control
  job_t                    [                JOB_SLOTS-1:0] jobs;
  logic                                                    start_valid;
  logic                                                    start_ready;
  frame_tag_t                                              start_frame;
  logic                                                    flush;
  logic                    [               UNIT_COUNT-1:0] unit_idle;
  logic                    [               UNIT_COUNT-1:0] clk_force;
  logic                    [               UNIT_COUNT-1:0] unit_busy;
  logic                    [               UNIT_COUNT-1:0] gated_clk;
  logic                                                    read_error;
  logic                                                    write_error;
  logic                                                    report_valid;
  frame_report_t                                           report;
  logic                    [                   ADDR_W-1:0] ring_base;
  logic                    [                         31:0] ring_size;
  logic                    [                         31:0] ring_rdptr;
  logic                                                    ring_rdptr_moved;
  logic                    [                         31:0] ring_wrptr;
  logic                                                    ring_restart;

  // row buffer
  logic                                                    row_valid;
  logic                                                    row_ready;
  row_token_t                                              row_token;
  logic                                                    cd_rb_valid;
  logic                                                    cd_rb_ready;
  rowbuf_addr_t                                            cd_rb_addr;
  logic                                                    cd_rb_data_valid;
  logic                    [                   WORD_W-1:0] cd_rb_data;
  logic                                                    fd_rb_valid;
  logic                                                    fd_rb_ready;
  rowbuf_addr_t                                            fd_rb_addr;
  logic                                                    fd_rb_data_valid;
  logic                    [                   WORD_W-1:0] fd_rb_data;
  logic                                                    chroma_rb_valid;
  logic                                                    chroma_rb_ready;
  rowbuf_addr_t                                            chroma_rb_addr;
  logic                                                    chroma_rb_data_valid;
  logic                    [                   WORD_W-1:0] chroma_rb_data;
  logic                                                    cd_row_release;
  logic                                                    fd_row_release;
  logic                                                    chroma_row_release;

  // top line
  logic                                                    cd_nbr_valid;
  logic                                                    cd_nbr_ready;
  nbr_rd_req_t                                             cd_nbr_req;
  logic                                                    cd_nbr_data_valid;
  logic                    [                   WORD_W-1:0] cd_nbr_data;
  logic                                                    fd_nbr_valid;
  logic                                                    fd_nbr_ready;
  nbr_rd_req_t                                             fd_nbr_req;
  logic                                                    fd_nbr_data_valid;
  logic                    [                   WORD_W-1:0] fd_nbr_data;
  nbr_syntax_t                                             fd_nbr_syntax;
  logic                                                    rec_nbr_wr_valid;
  logic                                                    rec_nbr_wr_ready;
  nbr_wr_req_t                                             rec_nbr_wr_req;
  logic                    [                   WORD_W-1:0] rec_nbr_wr_data;
  nbr_syntax_t                                             rec_nbr_wr_syntax;
  logic                                                    chroma_nbr_valid;
  logic                                                    chroma_nbr_ready;
  nbr_rd_req_t                                             chroma_nbr_req;
  logic                                                    chroma_nbr_data_valid;
  logic                    [                   WORD_W-1:0] chroma_nbr_data;
  logic                                                    chroma_nbr_wr_valid;
  logic                                                    chroma_nbr_wr_ready;
  nbr_wr_req_t                                             chroma_nbr_wr_req;
  logic                    [                   WORD_W-1:0] chroma_nbr_wr_data;

  // decisions
  logic                                                    cd_valid;
  logic                                                    cd_ready;
  cd_mb_t                                                  cd_mb;
  logic                                                    fd_mb_valid;
  logic                                                    fd_mb_ready;
  logic                                                    chroma_mb_valid;
  logic                                                    chroma_mb_ready;
  loop_mb_t                                                loop_mb;
  logic                                                    mb_bits_valid;
  mb_bits_t                                                mb_bits;
  logic                                                    cap_count_valid;
  logic                                                    cap_count_ready;
  cap_count_t                                              cap_count;
  logic                    [                JOB_SLOTS-1:0] cap_reached;

  // loop internals
  logic                                                    blk_valid;
  logic                                                    blk_ready;
  alr_loop_pkg::rec_blk_t                                  blk;
  logic                                                    rec_done_valid;
  alr_loop_pkg::rec_done_t                                 rec_done;

  // coefficient buffer
  logic                    [               COEF_SLOTS-1:0] coef_luma_free;
  logic                    [               COEF_SLOTS-1:0] coef_chroma_free;
  logic                                                    luma_coef_wr_valid;
  logic                    [              COEF_SLOT_W-1:0] luma_coef_wr_slot;
  logic                    [                          4:0] luma_coef_wr_word;
  logic                    [              COEF_WORD_W-1:0] luma_coef_wr_data;
  logic                                                    luma_info_valid;
  logic                    [              COEF_SLOT_W-1:0] luma_info_slot;
  mb_luma_info_t                                           luma_info;
  logic                                                    chroma_coef_wr_valid;
  logic                    [              COEF_SLOT_W-1:0] chroma_coef_wr_slot;
  logic                    [                          3:0] chroma_coef_wr_word;
  logic                    [              COEF_WORD_W-1:0] chroma_coef_wr_data;
  logic                                                    chroma_info_valid;
  logic                    [              COEF_SLOT_W-1:0] chroma_info_slot;
  mb_chroma_info_t                                         chroma_info;

  // bin channels and bytes
  logic                                                    reg_valid;
  logic                                                    reg_ready;
  logic                    [           REG_LANE_CNT_W-1:0] reg_count;
  reg_entry_t              [                REG_LANES-1:0] reg_entries;
  logic                                                    byp_valid;
  logic                                                    byp_ready;
  logic                    [           BYP_LANE_CNT_W-1:0] byp_count;
  logic                    [                BYP_LANES-1:0] byp_bins;
  logic                                                    out_valid;
  logic                                                    out_ready;
  out_item_t                                               out_item;
  logic                                                    verdict_valid;
  logic                                                    verdict_pcm;
  logic                                                    run_long;
  logic                                                    recon_luma_wr_valid;
  logic                    [              COEF_SLOT_W-1:0] recon_luma_wr_slot;
  logic                    [  $clog2(RECON_LUMA_ROWS)-1:0] recon_luma_wr_row;
  logic                    [               LINE_BYTES-1:0] recon_luma_wr_mask;
  logic                    [                   WORD_W-1:0] recon_luma_wr_data;
  logic                                                    recon_chroma_wr_valid;
  logic                    [              COEF_SLOT_W-1:0] recon_chroma_wr_slot;
  logic                    [$clog2(RECON_CHROMA_ROWS)-1:0] recon_chroma_wr_row;
  logic                    [               LINE_BYTES-1:0] recon_chroma_wr_mask;
  logic                    [                   WORD_W-1:0] recon_chroma_wr_data;

  // clock gates
  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_gate
    alr_clk_gate u_gate (
        .i_clk  (i_clk),
        .i_en   (unit_busy[unit] | clk_force[unit] | flush),
        .i_rst_n(i_rst_n),
        .o_clk  (gated_clk[unit])
    );
  end

  alr_regs #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .o_jobs            (jobs),
      .o_start_valid     (start_valid),
      .i_start_ready     (start_ready),
      .o_start_frame     (start_frame),
      .o_flush           (flush),
      .i_unit_idle       (unit_idle),
      .o_clk_force       (clk_force),
      .i_read_error      (read_error),
      .i_write_error     (write_error),
      .i_report_valid    (report_valid),
      .i_report          (report),
      .o_ring_base       (ring_base),
      .o_ring_size       (ring_size),
      .o_ring_rdptr      (ring_rdptr),
      .o_ring_rdptr_moved(ring_rdptr_moved),
      .o_ring_restart    (ring_restart),
      .i_ring_wrptr      (ring_wrptr)
  );

  alr_fetch #(
      .MAX_WIDTH       (MAX_WIDTH),
      .READ_OUTSTANDING(READ_OUTSTANDING)
  ) u_fetch (
      .i_clk                 (gated_clk[UNIT_FETCH]),
      .i_rst_n               (i_rst_n),
      .i_flush               (flush),
      .o_idle                (unit_idle[UNIT_FETCH]),
      .o_busy                (unit_busy[UNIT_FETCH]),
      .i_jobs                (jobs),
      .i_start_valid         (start_valid),
      .o_start_ready         (start_ready),
      .i_start_frame         (start_frame),
      .o_read_error          (read_error),
      .o_arvalid             (o_arvalid),
      .i_arready             (i_arready),
      .o_arid                (o_arid),
      .o_araddr              (o_araddr),
      .o_arlen               (o_arlen),
      .o_arsize              (o_arsize),
      .o_arburst             (o_arburst),
      .o_arcache             (o_arcache),
      .o_arprot              (o_arprot),
      .i_rvalid              (i_rvalid),
      .o_rready              (o_rready),
      .i_rid                 (i_rid),
      .i_rdata               (i_rdata),
      .i_rresp               (i_rresp),
      .i_rlast               (i_rlast),
      .o_row_valid           (row_valid),
      .i_row_ready           (row_ready),
      .o_row_token           (row_token),
      .i_cd_rb_valid         (cd_rb_valid),
      .o_cd_rb_ready         (cd_rb_ready),
      .i_cd_rb_addr          (cd_rb_addr),
      .o_cd_rb_data_valid    (cd_rb_data_valid),
      .o_cd_rb_data          (cd_rb_data),
      .i_fd_rb_valid         (fd_rb_valid),
      .o_fd_rb_ready         (fd_rb_ready),
      .i_fd_rb_addr          (fd_rb_addr),
      .o_fd_rb_data_valid    (fd_rb_data_valid),
      .o_fd_rb_data          (fd_rb_data),
      .i_chroma_rb_valid     (chroma_rb_valid),
      .o_chroma_rb_ready     (chroma_rb_ready),
      .i_chroma_rb_addr      (chroma_rb_addr),
      .o_chroma_rb_data_valid(chroma_rb_data_valid),
      .o_chroma_rb_data      (chroma_rb_data),
      .i_cd_row_release      (cd_row_release),
      .i_fd_row_release      (fd_row_release),
      .i_chroma_row_release  (chroma_row_release)
  );

  alr_nbr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_nbr (
      .i_clk              (gated_clk[UNIT_NBR]),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush),
      .o_idle             (unit_idle[UNIT_NBR]),
      .o_busy             (unit_busy[UNIT_NBR]),
      .i_jobs             (jobs),
      .i_cd_valid         (cd_nbr_valid),
      .o_cd_ready         (cd_nbr_ready),
      .i_cd_req           (cd_nbr_req),
      .o_cd_data_valid    (cd_nbr_data_valid),
      .o_cd_data          (cd_nbr_data),
      .i_fd_valid         (fd_nbr_valid),
      .o_fd_ready         (fd_nbr_ready),
      .i_fd_req           (fd_nbr_req),
      .o_fd_data_valid    (fd_nbr_data_valid),
      .o_fd_data          (fd_nbr_data),
      .o_fd_syntax        (fd_nbr_syntax),
      .i_luma_wr_valid    (rec_nbr_wr_valid),
      .o_luma_wr_ready    (rec_nbr_wr_ready),
      .i_luma_wr_req      (rec_nbr_wr_req),
      .i_luma_wr_data     (rec_nbr_wr_data),
      .i_luma_wr_syntax   (rec_nbr_wr_syntax),
      .i_chroma_valid     (chroma_nbr_valid),
      .o_chroma_ready     (chroma_nbr_ready),
      .i_chroma_req       (chroma_nbr_req),
      .o_chroma_data_valid(chroma_nbr_data_valid),
      .o_chroma_data      (chroma_nbr_data),
      .i_chroma_wr_valid  (chroma_nbr_wr_valid),
      .o_chroma_wr_ready  (chroma_nbr_wr_ready),
      .i_chroma_wr_req    (chroma_nbr_wr_req),
      .i_chroma_wr_data   (chroma_nbr_wr_data)
  );

  alr_cd u_cd (
      .i_clk           (gated_clk[UNIT_CD]),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .o_idle          (unit_idle[UNIT_CD]),
      .o_busy          (unit_busy[UNIT_CD]),
      .i_jobs          (jobs),
      .i_row_valid     (row_valid),
      .o_row_ready     (row_ready),
      .i_row_token     (row_token),
      .o_rb_valid      (cd_rb_valid),
      .i_rb_ready      (cd_rb_ready),
      .o_rb_addr       (cd_rb_addr),
      .i_rb_data_valid (cd_rb_data_valid),
      .i_rb_data       (cd_rb_data),
      .o_row_release   (cd_row_release),
      .o_nbr_valid     (cd_nbr_valid),
      .i_nbr_ready     (cd_nbr_ready),
      .o_nbr_req       (cd_nbr_req),
      .i_nbr_data_valid(cd_nbr_data_valid),
      .i_nbr_data      (cd_nbr_data),
      .o_mb_valid      (cd_valid),
      .i_mb_ready      (cd_ready),
      .o_mb            (cd_mb)
  );

  alr_rc u_rc (
      .i_clk         (gated_clk[UNIT_RC]),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .o_idle        (unit_idle[UNIT_RC]),
      .o_busy        (unit_busy[UNIT_RC]),
      .i_jobs        (jobs),
      .i_mb_valid    (cd_valid),
      .o_mb_ready    (cd_ready),
      .i_mb          (cd_mb),
      .o_fd_valid    (fd_mb_valid),
      .i_fd_ready    (fd_mb_ready),
      .o_chroma_valid(chroma_mb_valid),
      .i_chroma_ready(chroma_mb_ready),
      .o_mb          (loop_mb),
      .i_bits_valid  (mb_bits_valid),
      .i_bits        (mb_bits),
      .i_cap_valid   (cap_count_valid),
      .o_cap_ready   (cap_count_ready),
      .i_cap         (cap_count),
      .o_cap_reached (cap_reached)
  );

  alr_fd u_fd (
      .i_clk           (gated_clk[UNIT_FD]),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .o_idle          (unit_idle[UNIT_FD]),
      .o_busy          (unit_busy[UNIT_FD]),
      .i_jobs          (jobs),
      .i_mb_valid      (fd_mb_valid),
      .o_mb_ready      (fd_mb_ready),
      .i_mb            (loop_mb),
      .o_rb_valid      (fd_rb_valid),
      .i_rb_ready      (fd_rb_ready),
      .o_rb_addr       (fd_rb_addr),
      .i_rb_data_valid (fd_rb_data_valid),
      .i_rb_data       (fd_rb_data),
      .o_row_release   (fd_row_release),
      .o_nbr_valid     (fd_nbr_valid),
      .i_nbr_ready     (fd_nbr_ready),
      .o_nbr_req       (fd_nbr_req),
      .i_nbr_data_valid(fd_nbr_data_valid),
      .i_nbr_data      (fd_nbr_data),
      .i_nbr_syntax    (fd_nbr_syntax),
      .o_blk_valid     (blk_valid),
      .i_blk_ready     (blk_ready),
      .o_blk           (blk),
      .i_rec_done_valid(rec_done_valid),
      .i_rec_done      (rec_done),
      .i_coef_slot_free(coef_luma_free),
      .o_info_valid    (luma_info_valid),
      .o_info_slot     (luma_info_slot),
      .o_info          (luma_info)
  );

  alr_rec u_rec (
      .i_clk           (gated_clk[UNIT_REC]),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .o_idle          (unit_idle[UNIT_REC]),
      .o_busy          (unit_busy[UNIT_REC]),
      .i_blk_valid     (blk_valid),
      .o_blk_ready     (blk_ready),
      .i_blk           (blk),
      .o_done_valid    (rec_done_valid),
      .o_done          (rec_done),
      .o_coef_wr_valid (luma_coef_wr_valid),
      .o_coef_wr_slot  (luma_coef_wr_slot),
      .o_coef_wr_word  (luma_coef_wr_word),
      .o_coef_wr_data  (luma_coef_wr_data),
      .o_nbr_wr_valid  (rec_nbr_wr_valid),
      .i_nbr_wr_ready  (rec_nbr_wr_ready),
      .o_nbr_wr_req    (rec_nbr_wr_req),
      .o_nbr_wr_data   (rec_nbr_wr_data),
      .o_nbr_wr_syntax (rec_nbr_wr_syntax),
      .o_recon_wr_valid(recon_luma_wr_valid),
      .o_recon_wr_slot (recon_luma_wr_slot),
      .o_recon_wr_row  (recon_luma_wr_row),
      .o_recon_wr_mask (recon_luma_wr_mask),
      .o_recon_wr_data (recon_luma_wr_data)
  );

  alr_chroma u_chroma (
      .i_clk           (gated_clk[UNIT_CHROMA]),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .o_idle          (unit_idle[UNIT_CHROMA]),
      .o_busy          (unit_busy[UNIT_CHROMA]),
      .i_jobs          (jobs),
      .i_mb_valid      (chroma_mb_valid),
      .o_mb_ready      (chroma_mb_ready),
      .i_mb            (loop_mb),
      .o_rb_valid      (chroma_rb_valid),
      .i_rb_ready      (chroma_rb_ready),
      .o_rb_addr       (chroma_rb_addr),
      .i_rb_data_valid (chroma_rb_data_valid),
      .i_rb_data       (chroma_rb_data),
      .o_row_release   (chroma_row_release),
      .o_nbr_valid     (chroma_nbr_valid),
      .i_nbr_ready     (chroma_nbr_ready),
      .o_nbr_req       (chroma_nbr_req),
      .i_nbr_data_valid(chroma_nbr_data_valid),
      .i_nbr_data      (chroma_nbr_data),
      .o_nbr_wr_valid  (chroma_nbr_wr_valid),
      .i_nbr_wr_ready  (chroma_nbr_wr_ready),
      .o_nbr_wr_req    (chroma_nbr_wr_req),
      .o_nbr_wr_data   (chroma_nbr_wr_data),
      .i_coef_slot_free(coef_chroma_free),
      .o_coef_wr_valid (chroma_coef_wr_valid),
      .o_coef_wr_slot  (chroma_coef_wr_slot),
      .o_coef_wr_word  (chroma_coef_wr_word),
      .o_coef_wr_data  (chroma_coef_wr_data),
      .o_info_valid    (chroma_info_valid),
      .o_info_slot     (chroma_info_slot),
      .o_info          (chroma_info),
      .o_recon_wr_valid(recon_chroma_wr_valid),
      .o_recon_wr_slot (recon_chroma_wr_slot),
      .o_recon_wr_row  (recon_chroma_wr_row),
      .o_recon_wr_mask (recon_chroma_wr_mask),
      .o_recon_wr_data (recon_chroma_wr_data)
  );

  alr_se #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_se (
      .i_clk                  (gated_clk[UNIT_SE]),
      .i_rst_n                (i_rst_n),
      .i_flush                (flush),
      .o_idle                 (unit_idle[UNIT_SE]),
      .o_busy                 (unit_busy[UNIT_SE]),
      .i_jobs                 (jobs),
      .o_luma_slot_free       (coef_luma_free),
      .o_chroma_slot_free     (coef_chroma_free),
      .i_luma_wr_valid        (luma_coef_wr_valid),
      .i_luma_wr_slot         (luma_coef_wr_slot),
      .i_luma_wr_word         (luma_coef_wr_word),
      .i_luma_wr_data         (luma_coef_wr_data),
      .i_luma_info_valid      (luma_info_valid),
      .i_luma_info_slot       (luma_info_slot),
      .i_luma_info            (luma_info),
      .i_chroma_wr_valid      (chroma_coef_wr_valid),
      .i_chroma_wr_slot       (chroma_coef_wr_slot),
      .i_chroma_wr_word       (chroma_coef_wr_word),
      .i_chroma_wr_data       (chroma_coef_wr_data),
      .i_chroma_info_valid    (chroma_info_valid),
      .i_chroma_info_slot     (chroma_info_slot),
      .i_chroma_info          (chroma_info),
      .i_recon_luma_wr_valid  (recon_luma_wr_valid),
      .i_recon_luma_wr_slot   (recon_luma_wr_slot),
      .i_recon_luma_wr_row    (recon_luma_wr_row),
      .i_recon_luma_wr_mask   (recon_luma_wr_mask),
      .i_recon_luma_wr_data   (recon_luma_wr_data),
      .i_recon_chroma_wr_valid(recon_chroma_wr_valid),
      .i_recon_chroma_wr_slot (recon_chroma_wr_slot),
      .i_recon_chroma_wr_row  (recon_chroma_wr_row),
      .i_recon_chroma_wr_mask (recon_chroma_wr_mask),
      .i_recon_chroma_wr_data (recon_chroma_wr_data),
      .i_verdict_valid        (verdict_valid),
      .i_verdict_pcm          (verdict_pcm),
      .i_run_long             (run_long),
      .o_reg_valid            (reg_valid),
      .i_reg_ready            (reg_ready),
      .o_reg_count            (reg_count),
      .o_reg_entries          (reg_entries),
      .o_byp_valid            (byp_valid),
      .i_byp_ready            (byp_ready),
      .o_byp_count            (byp_count),
      .o_byp_bins             (byp_bins)
  );


  alr_cabac u_cabac (
      .i_clk          (gated_clk[UNIT_CABAC]),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .o_idle         (unit_idle[UNIT_CABAC]),
      .o_busy         (unit_busy[UNIT_CABAC]),
      .i_reg_valid    (reg_valid),
      .o_reg_ready    (reg_ready),
      .i_reg_count    (reg_count),
      .i_reg_entries  (reg_entries),
      .i_byp_valid    (byp_valid),
      .o_byp_ready    (byp_ready),
      .i_byp_count    (byp_count),
      .i_byp_bins     (byp_bins),
      .o_out_valid    (out_valid),
      .i_out_ready    (out_ready),
      .o_out_item     (out_item),
      .o_bits_valid   (mb_bits_valid),
      .o_bits         (mb_bits),
      .o_verdict_valid(verdict_valid),
      .o_verdict_pcm  (verdict_pcm),
      .o_run_long     (run_long)
  );

  alr_nal u_nal (
      .i_clk             (gated_clk[UNIT_NAL]),
      .i_rst_n           (i_rst_n),
      .i_flush           (flush),
      .o_idle            (unit_idle[UNIT_NAL]),
      .o_busy            (unit_busy[UNIT_NAL]),
      .i_jobs            (jobs),
      .i_out_valid       (out_valid),
      .o_out_ready       (out_ready),
      .i_out_item        (out_item),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_rdptr      (ring_rdptr),
      .i_ring_rdptr_moved(ring_rdptr_moved),
      .i_ring_restart    (ring_restart),
      .o_ring_wrptr      (ring_wrptr),
      .o_report_valid    (report_valid),
      .o_cap_valid       (cap_count_valid),
      .i_cap_ready       (cap_count_ready),
      .o_cap             (cap_count),
      .i_cap_reached     (cap_reached),
      .o_report          (report),
      .o_write_error     (write_error),
      .o_awvalid         (o_awvalid),
      .i_awready         (i_awready),
      .o_awid            (o_awid),
      .o_awaddr          (o_awaddr),
      .o_awlen           (o_awlen),
      .o_awsize          (o_awsize),
      .o_awburst         (o_awburst),
      .o_awcache         (o_awcache),
      .o_awprot          (o_awprot),
      .o_wvalid          (o_wvalid),
      .i_wready          (i_wready),
      .o_wdata           (o_wdata),
      .o_wstrb           (o_wstrb),
      .o_wlast           (o_wlast),
      .i_bvalid          (i_bvalid),
      .o_bready          (o_bready),
      .i_bid             (i_bid),
      .i_bresp           (i_bresp)
  );

endmodule
