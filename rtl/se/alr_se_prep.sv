module alr_se_prep
  import alr_pkg::*;
  import alr_se_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic      i_item_valid,
    output logic      o_item_ready,
    input  raw_item_t i_item,

    output logic  o_item_valid,
    input  logic  i_item_ready,
    output item_t o_item,

    output logic o_busy,
    output logic o_idle
);

  localparam int unsigned GROUPS = BLOCK_COEFS / 8;

  // one level in reversed scan order, as the list needs it, with running counts inside its
  // group of eight: levels and levels above 1 ahead of it, prefix bins up to and including it
  typedef struct packed {
    logic [3:0]            local_levels;
    logic [3:0]            local_above;
    logic [6:0]            local_bins;
    logic                  valid;
    logic                  sign;
    logic                  big;
    logic                  one;
    logic [PREFIX_W-1:0]   prefix;
    logic [PREFIX_W-1:0]   size;
    logic [SUFFIX_Q_W-1:0] suffix_q;
    logic [MAG_W-1:0]      suffix;
  } attr_t;

  // a listed level with its distance to the front of the list
  typedef struct packed {
    logic             valid;
    logic [POS_W-1:0] shift;
    level_t           level;
  } route_t;

  // block fields that ride along both stages
  typedef struct packed {
    step_kind_e             kind;
    header_t                header;
    slice_info_t            slice;
    logic                   last_in_slice;
    cat_e                   cat;
    logic [POS_W-1:0]       max_pos;
    logic                   cbf;
    logic [1:0]             cbf_inc;
    logic [BLOCK_COEFS-1:0] mask;
    logic [POS_W-1:0]       last_pos;
  } held_t;

  logic                     one_valid_r;
  held_t                    one_r;
  attr_t  [BLOCK_COEFS-1:0] one_attr_r;
  logic                     one_advance;
  logic                     two_valid_r;
  held_t                    two_r;
  route_t [BLOCK_COEFS-1:0] two_route_r;
  logic                     two_advance;

  held_t                    held;
  attr_t  [BLOCK_COEFS-1:0] attr;
  route_t [BLOCK_COEFS-1:0] route;
  level_t [BLOCK_COEFS-1:0] list;

  // stage one: level attributes in reversed scan order and the last position
  always_comb begin
    logic [      15:0]      value;
    logic [ MAG_W-1:0]      mag;
    logic [GROUPS-1:0]      group_any;
    logic [       2:0]      group_top;
    logic [       7:0]      bits;
    logic [       2:0]      bit_top;
    logic [       7:0][3:0] levels;
    logic [       7:0][3:0] above;
    logic [       7:0][6:0] bin_run;

    for (int r = 0; r < BLOCK_COEFS; r++) begin
      value            = i_item.block.level[BLOCK_COEFS-1-r];
      mag              = value[15] ? ~value[MAG_W-1:0] : value[MAG_W-1:0] - 1'b1;
      attr[r].valid    = i_item.block.mask[BLOCK_COEFS-1-r];
      attr[r].sign     = value[15];
      attr[r].big      = mag >= MAG_W'(PREFIX_MAX);
      attr[r].one      = mag == '0;
      attr[r].prefix   = attr[r].big ? PREFIX_W'(PREFIX_MAX) : mag[PREFIX_W-1:0];
      attr[r].size     = attr[r].big ? PREFIX_W'(PREFIX_MAX) : mag[PREFIX_W-1:0] + 1'b1;
      attr[r].suffix   = mag - MAG_W'(PREFIX_MAX - 1);
      attr[r].suffix_q = '0;
      for (int j = 1; j < MAG_W; j++) begin
        if (attr[r].suffix[j]) begin
          attr[r].suffix_q = SUFFIX_Q_W'(j);
        end
      end
    end

    // running counts inside each group, three doubling steps
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < 8; j++) begin
        levels[j]  = 4'(attr[8*g+j].valid);
        above[j]   = 4'(attr[8*g+j].valid && !attr[8*g+j].one);
        bin_run[j] = attr[8*g+j].valid ? 7'(attr[8*g+j].size) : '0;
      end
      for (int d = 1; d < 8; d = 2 * d) begin
        for (int j = 7; j >= d; j--) begin
          levels[j]  = levels[j] + levels[j-d];
          above[j]   = above[j] + above[j-d];
          bin_run[j] = bin_run[j] + bin_run[j-d];
        end
      end
      for (int j = 0; j < 8; j++) begin
        attr[8*g+j].local_levels = levels[j] - 4'(attr[8*g+j].valid);
        attr[8*g+j].local_above  = above[j] - 4'(attr[8*g+j].valid && !attr[8*g+j].one);
        attr[8*g+j].local_bins   = bin_run[j];
      end
    end

    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |i_item.block.mask[8*g+:8];
    end
    group_top = '0;
    for (int g = 1; g < GROUPS; g++) begin
      if (group_any[g]) begin
        group_top = 3'(g);
      end
    end
    bits    = i_item.block.mask[8*group_top+:8];
    bit_top = '0;
    for (int j = 1; j < 8; j++) begin
      if (bits[j]) begin
        bit_top = 3'(j);
      end
    end

    held               = '0;
    held.kind          = i_item.kind;
    held.header        = i_item.header;
    held.slice         = i_item.slice;
    held.last_in_slice = i_item.last_in_slice;
    held.cat           = i_item.block.cat;
    held.max_pos       = i_item.block.max_pos;
    held.cbf           = i_item.block.cbf;
    held.cbf_inc       = i_item.block.cbf_inc;
    held.mask          = i_item.block.mask;
    held.last_pos      = {group_top, bit_top};
  end

  assign one_advance  = one_valid_r && (!two_valid_r || two_advance);
  assign o_item_ready = !one_valid_r || one_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      one_valid_r <= 1'b0;
    end else if (o_item_ready) begin
      one_valid_r <= i_item_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_item_ready && i_item_valid) begin
      one_r <= held;
      if (i_item.kind == STEP_BLOCK) begin
        one_attr_r <= attr;
      end
    end
  end

  // stage two: group bases by three doubling steps over the groups, then the list fields
  always_comb begin
    logic [GROUPS-1:0][    POS_W-1:0] base_levels;
    logic [GROUPS-1:0][      POS_W:0] base_above;
    logic [GROUPS-1:0][BIN_POS_W-1:0] base_bins;
    logic [ POS_W-1:0]                levels;
    logic [   POS_W:0]                above;
    logic [       2:0]                first_count;
    logic [       2:0]                rest_count;

    for (int g = 0; g < GROUPS; g++) begin
      if (g == 0) begin
        base_levels[g] = '0;
        base_above[g]  = '0;
        base_bins[g]   = '0;
      end else begin
        base_levels[g] = POS_W'(one_attr_r[8*g-1].local_levels) + POS_W'(one_attr_r[8*g-1].valid);
        base_above[g]  = (POS_W + 1)'(one_attr_r[8*g-1].local_above)
                       + (POS_W + 1)'(one_attr_r[8*g-1].valid && !one_attr_r[8*g-1].one);
        base_bins[g] = BIN_POS_W'(one_attr_r[8*g-1].local_bins);
      end
    end
    for (int d = 1; d < GROUPS; d = 2 * d) begin
      for (int g = GROUPS - 1; g >= d; g--) begin
        base_levels[g] = base_levels[g] + base_levels[g-d];
        base_above[g]  = base_above[g] + base_above[g-d];
        base_bins[g]   = base_bins[g] + base_bins[g-d];
      end
    end

    for (int r = 0; r < BLOCK_COEFS; r++) begin
      levels      = base_levels[r/8] + POS_W'(one_attr_r[r].local_levels);
      above       = base_above[r/8] + (POS_W + 1)'(one_attr_r[r].local_above);

      // numDecodAbsLevelEq1 matters only while numDecodAbsLevelGt1 is 0, when it equals the
      // levels listed so far
      first_count = (levels > POS_W'(3)) ? 3'd3 : 3'(levels);
      rest_count  = (above > (POS_W + 1)'(4)) ? 3'd4 : 3'(above);
      if (one_r.cat == CAT_CHROMA_DC && rest_count == 3'd4) begin
        rest_count = 3'd3;
      end

      route[r].valid           = one_attr_r[r].valid;
      route[r].shift           = POS_W'(r) - levels;
      route[r].level.valid     = one_attr_r[r].valid;
      route[r].level.sign      = one_attr_r[r].sign;
      route[r].level.big       = one_attr_r[r].big;
      route[r].level.prefix    = one_attr_r[r].prefix;
      route[r].level.size      = one_attr_r[r].size;
      route[r].level.bin_end   = base_bins[r/8] + BIN_POS_W'(one_attr_r[r].local_bins);
      route[r].level.ctx_first = (above != '0) ? 3'd0 : first_count + 3'd1;
      route[r].level.ctx_rest  = rest_count;
      route[r].level.suffix_q  = one_attr_r[r].suffix_q;
      route[r].level.suffix    = one_attr_r[r].suffix;
    end
  end

  assign two_advance = two_valid_r && i_item_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      two_valid_r <= 1'b0;
    end else if (one_advance) begin
      two_valid_r <= 1'b1;
    end else if (two_advance) begin
      two_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (one_advance) begin
      two_r <= one_r;
      if (one_r.kind == STEP_BLOCK) begin
        two_route_r <= route;
      end
    end
  end

  // compaction towards entry 0, one shift distance bit per layer from the lowest; levels never
  // collide because their distances never decrease and grow by less than their separation
  always_comb begin
    route_t [BLOCK_COEFS-1:0] layer;
    route_t [BLOCK_COEFS-1:0] next;

    layer = two_route_r;
    for (int k = 0; k < POS_W; k++) begin
      for (int r = 0; r < BLOCK_COEFS; r++) begin
        next[r]       = layer[r];
        next[r].valid = layer[r].valid && !layer[r].shift[k];
        if (r + (1 << k) < BLOCK_COEFS) begin
          if (layer[r+(1<<k)].valid && layer[r+(1<<k)].shift[k]) begin
            next[r] = layer[r+(1<<k)];
          end
        end
      end
      layer = next;
    end

    for (int r = 0; r < BLOCK_COEFS; r++) begin
      list[r]       = layer[r].level;
      list[r].valid = layer[r].valid;
    end
  end

  assign o_item_valid = two_valid_r;

  always_comb begin
    o_item                = '0;
    o_item.kind           = two_r.kind;
    o_item.header         = two_r.header;
    o_item.slice          = two_r.slice;
    o_item.last_in_slice  = two_r.last_in_slice;
    o_item.block.cat      = two_r.cat;
    o_item.block.max_pos  = two_r.max_pos;
    o_item.block.cbf      = two_r.cbf;
    o_item.block.cbf_inc  = two_r.cbf_inc;
    o_item.block.mask     = two_r.mask;
    o_item.block.last_pos = two_r.last_pos;
    o_item.block.list     = list;
  end

  assign o_busy = (i_item_valid && o_item_ready) || one_advance || two_advance;
  assign o_idle = !one_valid_r && !two_valid_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      two_r
  ))
  else $error("prepared item changed while stalled");

  a_block_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    two_valid_r && two_r.kind == STEP_BLOCK && two_r.cbf |-> list[0].valid)
  else $error("coded block without a listed level");
`endif

endmodule
