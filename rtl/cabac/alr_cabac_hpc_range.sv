module alr_cabac_hpc_range
  import alr_pkg::*;
  import alr_cabac_hpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_start,
    // the offered group starts a macroblock, so the range in front of it is saved
    input logic i_snap,
    input logic i_restore,

    input  logic       i_group_valid,
    output logic       o_group_ready,
    input  hpc_group_t i_group,

    output logic                             o_valid,
    input  logic                             i_ready,
    output logic        [REG_LANE_CNT_W-1:0] o_count,
    output hpc_result_t [         GROUP-1:0] o_results,

    output logic o_idle
);

  typedef struct packed {
    logic [7:0]          range;
    logic [RENORM_W-1:0] shift;
  } unit_t;

  logic                                        group_valid_r;
  hpc_group_t                                  group_r;
  logic                                        group_first_r;
  logic                                        advance;
  logic                                        move;

  // bits 7:0 only, because bit 8 of a normalized range is always set
  logic        [               7:0]            range_r;
  logic        [               7:0]            range_nxt;
  logic        [               7:0]            range_snap_r;

  unit_t       [         GROUP-1:0][GROUP-1:0] path_unit;
  unit_t       [         GROUP-1:0]            lane_unit;
  logic        [         GROUP-1:0][      7:0] lane_range;

  logic                                        out_valid_r;
  logic        [REG_LANE_CNT_W-1:0]            out_count_r;
  hpc_result_t [         GROUP-1:0]            results_r;
  hpc_result_t [         GROUP-1:0]            results_nxt;
  logic        [REG_LANE_CNT_W-1:0]            count;

  // full unit, or the lps-only unit when lps is tied high
  function automatic unit_t range_unit(logic [7:0] range, logic lps, hpc_candidates_t candidates);
    unit_t       result;
    logic  [1:0] quarter;
    logic  [8:0] difference;
    quarter    = range[7:6];
    difference = {1'b0, range} - {1'b0, candidates.range_lps[quarter]};
    if (lps) begin
      result.range = candidates.range_lps_norm[quarter];
      result.shift = candidates.lps_shift[quarter];
    end else if (difference[8]) begin
      result.range = {difference[6:0], 1'b0};
      result.shift = RENORM_W'(1);
    end else begin
      result.range = difference[7:0];
      result.shift = '0;
    end
    return result;
  endfunction

  // group register
  assign advance       = !out_valid_r || i_ready;
  assign move          = group_valid_r && advance;
  assign o_group_ready = !group_valid_r || advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_restore) begin
      group_valid_r <= 1'b0;
    end else if (o_group_ready) begin
      group_valid_r <= i_group_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_group_valid && o_group_ready) begin
      group_r       <= i_group;
      group_first_r <= i_snap;
    end
  end

  // path p places the lps-only unit at lane p and full units on the other three lanes
  for (genvar path = 0; path < GROUP; path++) begin : g_path
    for (genvar lane = 0; lane < GROUP; lane++) begin : g_lane
      logic [7:0] unit_in;
      if (lane == 0) begin : g_first
        assign unit_in = range_r;
      end else begin : g_next
        assign unit_in = path_unit[path][lane-1].range;
      end
      assign path_unit[path][lane] = range_unit(
          unit_in, group_r.lanes[lane].lps || (lane == path), group_r.lanes[lane].candidates
      );
    end
  end

  // one-hot path select
  always_comb begin
    lane_unit = '0;
    for (int path = 0; path < GROUP; path++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        lane_unit[lane] |= group_r.path[path] ? path_unit[path][lane] : '0;
      end
    end
  end

  assign lane_range[0] = range_r;
  for (genvar lane = 1; lane < GROUP; lane++) begin : g_lane_range
    assign lane_range[lane] = lane_unit[lane-1].range;
  end

  always_comb begin
    range_nxt = '0;
    count     = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      range_nxt |= group_r.last[lane] ? lane_unit[lane].range : '0;
      count |= group_r.last[lane] ? REG_LANE_CNT_W'(lane + 1) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      range_r <= IRANGE_INIT[7:0];
    end else if (i_restore) begin
      range_r <= range_snap_r;
    end else if (move) begin
      range_r <= range_nxt;
    end
  end

  // range in front of the first group of the newest macroblock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_snap_r <= IRANGE_INIT[7:0];
    end else if (move && group_first_r) begin
      range_snap_r <= range_r;
    end
  end

  // results
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      results_nxt[lane].kind       = group_r.lanes[lane].kind;
      results_nxt[lane].bin        = group_r.lanes[lane].bin;
      results_nxt[lane].tag        = group_r.lanes[lane].tag;
      results_nxt[lane].lps        = group_r.lanes[lane].lps;
      results_nxt[lane].range      = {1'b1, lane_range[lane]};
      results_nxt[lane].range_next = {1'b1, lane_unit[lane].range};
      results_nxt[lane].shift      = lane_unit[lane].shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_restore) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      out_count_r <= count;
      results_r   <= results_nxt;
    end
  end

  assign o_valid   = out_valid_r;
  assign o_count   = out_count_r;
  assign o_results = results_r;
  assign o_idle    = !group_valid_r && !out_valid_r;

`ifndef SYNTHESIS
  // the stored range holds bits 7:0, so 8'hff would be 511
  a_range_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_r != 8'hff)
  else $error("range register above 510");
`endif

endmodule
