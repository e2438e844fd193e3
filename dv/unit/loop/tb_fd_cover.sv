module tb_fd_cover
  import alr_pkg::*;
  import alr_loop_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_flush,
    input logic     i_mb_valid,
    input logic     i_mb_ready,
    input loop_mb_t i_mb,
    input logic     i_blk_valid,
    input logic     i_blk_ready,
    input rec_blk_t i_blk,
    input logic     i_info_valid
);

  int unsigned       open_mbs;
  int unsigned       runs        [4][4];
  logic              slice_first;
  logic              paired;
  logic        [1:0] rank;
  logic        [1:0] block;
  int unsigned       block_runs;

  // winning candidate of an Intra 8x8 block, and the runs before its commit
  covergroup cg_fd_commit;
    cp_rank: coverpoint rank;
    cp_block: coverpoint block;
    cp_runs: coverpoint block_runs {
      bins none = {0};
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins more = {[5 : $]};
    }
    x_rank_block: cross cp_rank, cp_block;
    x_rank_runs: cross cp_rank, cp_runs;
  endgroup

  // the single Intra 16x16 candidate, by quadrant
  covergroup cg_fd_i16;
    cp_block: coverpoint block;
  endgroup

  // slice starts against the macroblock pair in the loop
  covergroup cg_fd_pair;
    cp_slice_first: coverpoint slice_first {bins interior = {1'b0}; bins first = {1'b1};}
    cp_paired: coverpoint paired {bins alone = {1'b0}; bins paired = {1'b1};}
    x_edge: cross cp_slice_first, cp_paired;
  endgroup

  cg_fd_commit commit_cover = new();
  cg_fd_i16    i16_cover = new();
  cg_fd_pair   pair_cover = new();

  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      open_mbs <= 0;
      for (int tag = 0; tag < 4; tag++) begin
        for (int index = 0; index < 4; index++) begin
          runs[tag][index] <= 0;
        end
      end
    end else begin
      if (i_mb_valid && i_mb_ready) begin
        slice_first = i_mb.cd.pos.first_in_slice;
        paired      = open_mbs != 0;
        pair_cover.sample();
      end
      open_mbs <= open_mbs + int'(i_mb_valid && i_mb_ready) - int'(i_info_valid);

      if (i_blk_valid && i_blk_ready) begin
        block = i_blk.blk;
        if (i_blk.i16) begin
          i16_cover.sample();
        end else if (i_blk.op == REC_COMMIT) begin
          rank       = i_blk.cand;
          block_runs = runs[i_blk.tag][i_blk.blk];
          commit_cover.sample();
          runs[i_blk.tag][i_blk.blk] <= 0;
        end else begin
          runs[i_blk.tag][i_blk.blk] <= runs[i_blk.tag][i_blk.blk] + 1;
        end
      end
    end
  end

endmodule

bind alr_fd tb_fd_cover u_fd_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_mb_valid  (i_mb_valid),
    .i_mb_ready  (o_mb_ready),
    .i_mb        (i_mb),
    .i_blk_valid (o_blk_valid),
    .i_blk_ready (i_blk_ready),
    .i_blk       (o_blk),
    .i_info_valid(o_info_valid)
);
