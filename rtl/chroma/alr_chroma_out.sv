module alr_chroma_out
  import alr_pkg::*;
  import alr_chroma_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_flush,
    output logic                                             o_idle,
    output logic                                             o_busy,
    input  logic                                             i_levels_valid,
    input  mb_chroma_info_t                                  i_info,
    input  logic            [CHROMA_LEVELS-1:0][LEVEL_W-1:0] i_levels,
    input  logic            [   COEF_SLOTS-1:0]              i_coef_slot_free,
    output logic                                             o_coef_wr_valid,
    output logic            [  COEF_SLOT_W-1:0]              o_coef_wr_slot,
    output logic            [              3:0]              o_coef_wr_word,
    output logic            [  COEF_WORD_W-1:0]              o_coef_wr_data,
    output logic                                             o_info_valid,
    output logic            [  COEF_SLOT_W-1:0]              o_info_slot,
    output mb_chroma_info_t                                  o_info,
    input  logic                                             i_line_valid,
    input  nbr_wr_req_t                                      i_line_req,
    input  logic            [       WORD_W-1:0]              i_line,
    output logic                                             o_nbr_wr_valid,
    input  logic                                             i_nbr_wr_ready,
    output nbr_wr_req_t                                      o_nbr_wr_req,
    output logic            [       WORD_W-1:0]              o_nbr_wr_data
);

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_WAIT,
    WRITE_WORDS,
    WRITE_INFO
  } write_state_e;

  write_state_e                      state_r;
  logic            [COEF_SLOT_W-1:0] slot_r;
  logic            [            3:0] word_r;
  mb_chroma_info_t                   info_r;
  logic                              line_valid_r;
  nbr_wr_req_t                       line_req_r;
  logic            [     WORD_W-1:0] line_r;

  // coefficient slot writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= WRITE_IDLE;
      slot_r  <= '0;
      word_r  <= '0;
    end else begin
      case (state_r)
        WRITE_IDLE: begin
          if (i_levels_valid) begin
            state_r <= WRITE_WAIT;
          end
        end
        WRITE_WAIT: begin
          if (i_coef_slot_free[slot_r]) begin
            state_r <= WRITE_WORDS;
            word_r  <= '0;
          end
        end
        WRITE_WORDS: begin
          word_r <= word_r + 1'b1;
          if (word_r == 4'(WORDS - 1)) begin
            state_r <= WRITE_INFO;
          end
        end
        default: begin
          state_r <= WRITE_IDLE;
          slot_r  <= (slot_r == COEF_SLOT_W'(COEF_SLOTS - 1)) ? '0 : slot_r + 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_levels_valid && (state_r == WRITE_IDLE)) begin
      info_r <= i_info;
    end
  end

  assign o_coef_wr_valid = (state_r == WRITE_WORDS) && i_rst_n && !i_flush;
  assign o_coef_wr_slot  = slot_r;
  assign o_coef_wr_word  = word_r;
  assign o_coef_wr_data  = i_levels[LEVELS_PER_WORD*word_r+:LEVELS_PER_WORD];
  assign o_info_valid    = (state_r == WRITE_INFO) && i_rst_n && !i_flush;
  assign o_info_slot     = slot_r;
  assign o_info          = info_r;

  // bottom line commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      line_valid_r <= 1'b0;
    end else if (i_line_valid) begin
      line_valid_r <= 1'b1;
    end else if (i_nbr_wr_ready) begin
      line_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line_valid) begin
      line_req_r <= i_line_req;
      line_r     <= i_line;
    end
  end

  assign o_nbr_wr_valid = line_valid_r && i_rst_n && !i_flush;
  assign o_nbr_wr_req = line_req_r;
  assign o_nbr_wr_data = line_r;

  assign o_idle = !i_levels_valid && (state_r == WRITE_IDLE) && !i_line_valid && !line_valid_r;

  // a full slot or a waiting commit needs no clock
  assign o_busy         = i_levels_valid || ((state_r == WRITE_WAIT) && i_coef_slot_free[slot_r])
                          || (state_r == WRITE_WORDS) || (state_r == WRITE_INFO) || i_line_valid
                          || (line_valid_r && i_nbr_wr_ready);

`ifndef SYNTHESIS
  a_levels_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_levels_valid |-> state_r == WRITE_IDLE)
  else $error("levels arrived while the previous macroblock was being written");

  a_line_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_line_valid |-> !line_valid_r)
  else $error("bottom line arrived before the previous one committed");

  a_slot_free_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_coef_wr_valid |-> i_coef_slot_free[slot_r])
  else $error("slot %0d taken while its words were written", slot_r);

  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_nbr_wr_valid && !i_nbr_wr_ready |=> o_nbr_wr_valid && $stable(
      o_nbr_wr_req
  ) && $stable(
      o_nbr_wr_data
  ))
  else $error("commit changed while waiting");
`endif

endmodule
