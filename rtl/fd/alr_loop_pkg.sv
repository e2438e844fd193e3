package alr_loop_pkg;
  import alr_pkg::*;

  localparam int unsigned TAG_W = 2;

  typedef logic [7:0][7:0][PIX_W-1:0] blk_pix_t;
  typedef logic [7:0][PIX_W-1:0] pix8_t;

  typedef enum logic {
    REC_RUN    = 1'b0,
    REC_COMMIT = 1'b1
  } rec_op_e;

  // one candidate run offered to reconstruction, or the decision naming a block's winner
  typedef struct packed {
    rec_op_e                op;
    logic                   final_run;
    logic [1:0]             cand;
    logic [TAG_W-1:0]       tag;
    logic [1:0]             blk;
    logic                   i16;
    logic                   zero;
    logic [I8_MODE_W-1:0]   mode;
    logic [QP_W-1:0]        qp;
    logic [COEF_SLOT_W-1:0] slot;
    nbr_wr_req_t            nbr;
    blk_pix_t               src;
    blk_pix_t               pred;
  } rec_blk_t;

  // a block commit and the end of a macroblock's coefficient writes
  typedef struct packed {
    logic             commit;
    logic [TAG_W-1:0] tag;
    logic [1:0]       blk;
    logic             nonzero;
    pix8_t            right;
    pix8_t            bottom;
    logic             written;
    logic [TAG_W-1:0] written_tag;
  } rec_done_t;

endpackage
