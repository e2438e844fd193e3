// Offers a stored slice to a coder on its two channels, in groups of any size that stay
// unchanged until they are taken.
module fv_cabac_feed
  import alr_pkg::*;
#(
    parameter int unsigned SLOTS   = 16,
    parameter int unsigned INDEX_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    input reg_entry_t [  SLOTS-1:0] i_entries,
    input logic       [INDEX_W-1:0] i_entry_total,
    input logic       [  SLOTS-1:0] i_bypass,
    input logic       [INDEX_W-1:0] i_bypass_total,

    input logic [REG_LANE_CNT_W-1:0] i_group,
    input logic [BYP_LANE_CNT_W-1:0] i_byp_group,

    output logic                            o_reg_valid,
    input  logic                            i_reg_ready,
    output logic       [REG_LANE_CNT_W-1:0] o_reg_count,
    output reg_entry_t [     REG_LANES-1:0] o_reg_entries,

    output logic                      o_byp_valid,
    input  logic                      i_byp_ready,
    output logic [BYP_LANE_CNT_W-1:0] o_byp_count,
    output logic [     BYP_LANES-1:0] o_byp_bins
);

  logic [       INDEX_W-1:0] sent_r;
  logic                      holding_r;
  logic [REG_LANE_CNT_W-1:0] held_r;
  logic [       INDEX_W-1:0] left;
  logic [       INDEX_W-1:0] byp_sent_r;
  logic                      byp_holding_r;
  logic [BYP_LANE_CNT_W-1:0] byp_held_r;
  logic [       INDEX_W-1:0] byp_left;

  // regular channel
  assign left        = i_entry_total - sent_r;
  assign o_reg_valid = i_start && (left != '0);
  assign o_reg_count = holding_r ? held_r
      : ((32'(i_group) < 32'(left)) ? i_group : REG_LANE_CNT_W'(left));

  always_comb begin
    for (int lane = 0; lane < REG_LANES; lane++) begin
      o_reg_entries[lane] = i_entries[INDEX_W'(32'(sent_r)+lane)];
    end
  end

  // bypass channel
  assign byp_left    = i_bypass_total - byp_sent_r;
  assign o_byp_valid = i_start && (byp_left != '0);
  assign o_byp_count = byp_holding_r ? byp_held_r
      : ((32'(i_byp_group) < 32'(byp_left)) ? i_byp_group : BYP_LANE_CNT_W'(byp_left));

  always_comb begin
    o_byp_bins = '0;
    for (int lane = 0; lane < BYP_LANES; lane++) begin
      if (lane < 32'(o_byp_count)) begin
        o_byp_bins[lane] = i_bypass[INDEX_W'(32'(byp_sent_r)+lane)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r        <= '0;
      holding_r     <= 1'b0;
      byp_sent_r    <= '0;
      byp_holding_r <= 1'b0;
    end else begin
      holding_r     <= o_reg_valid && !i_reg_ready;
      byp_holding_r <= o_byp_valid && !i_byp_ready;
      if (o_reg_valid && i_reg_ready) begin
        sent_r <= sent_r + INDEX_W'(o_reg_count);
      end
      if (o_byp_valid && i_byp_ready) begin
        byp_sent_r <= byp_sent_r + INDEX_W'(o_byp_count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    held_r     <= o_reg_count;
    byp_held_r <= o_byp_count;
  end

endmodule
