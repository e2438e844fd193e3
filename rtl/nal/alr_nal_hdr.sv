module alr_nal_hdr
  import alr_pkg::*;
  import alr_nal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic        i_start,
    input slice_info_t i_slice,
    input job_t        i_job,

    output logic       o_idle,
    output logic       o_busy,
    output logic       o_valid,
    input  logic       i_ready,
    output nal_bytes_t o_bytes
);

  localparam int unsigned ACC_W = FIELD_W + 8;
  localparam int unsigned ACC_LENGTH_W = $clog2(ACC_W + 1);
  localparam int unsigned UE_VALUE_W = MB_ADDR_W;

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_SPS_CODE0,
    ST_SPS_CODE1,
    ST_SPS_CODE2,
    ST_SPS_CODE3,
    ST_SPS_NAL,
    ST_SPS_PROFILE,
    ST_SPS_LEVEL,
    ST_SPS_FIXED,
    ST_SPS_WIDTH,
    ST_SPS_HEIGHT,
    ST_SPS_FLAGS,
    ST_SPS_CROP_LEFT,
    ST_SPS_CROP_RIGHT,
    ST_SPS_CROP_TOP,
    ST_SPS_CROP_BOTTOM,
    ST_SPS_TRAILING,
    ST_SPS_ALIGN,
    ST_PPS_CODE0,
    ST_PPS_CODE1,
    ST_PPS_CODE2,
    ST_PPS_CODE3,
    ST_PPS_NAL,
    ST_PPS_FIXED,
    ST_PPS_CHROMA,
    ST_PPS_FLAGS,
    ST_PPS_CHROMA_SECOND,
    ST_PPS_TRAILING,
    ST_PPS_ALIGN,
    ST_SLICE_CODE0,
    ST_SLICE_CODE1,
    ST_SLICE_CODE2,
    ST_SLICE_CODE3,
    ST_SLICE_NAL,
    ST_SLICE_FIRST_MB,
    ST_SLICE_FIXED,
    ST_SLICE_IDR,
    ST_SLICE_MARKING,
    ST_SLICE_QP,
    ST_SLICE_DEBLOCK,
    ST_SLICE_ALIGN
  } step_e;

  typedef enum logic [1:0] {
    FIELD_BITS,
    FIELD_RAW,
    FIELD_ALIGN_ZEROS,
    FIELD_ALIGN_ONES
  } field_kind_e;

  typedef struct packed {
    logic [FIELD_LENGTH_W-1:0] length;
    logic [FIELD_W-1:0]        value;
  } field_t;

  step_e                          step_r;
  step_e                          step_nxt;
  step_e                          step_run;
  logic        [       ACC_W-1:0] acc_r;
  logic        [       ACC_W-1:0] acc_nxt;
  logic                           acc_load;
  logic        [ACC_LENGTH_W-1:0] acc_length_r;
  logic        [ACC_LENGTH_W-1:0] acc_length_nxt;
  logic                           frame_start_r;
  logic                           frame_start_nxt;
  logic                           vcl_r;
  logic                           vcl_nxt;
  logic                           out_valid_r;
  logic                           out_valid_nxt;
  nal_bytes_t                     out_r;
  nal_bytes_t                     out_nxt;

  // header fields of the current slice
  slice_info_t                    slice_r;
  logic        [      MB_X_W-1:0] width_mbs_r;
  logic        [      MB_Y_W-1:0] height_mbs_r;
  logic        [             3:0] crop_right_r;
  logic        [             3:0] crop_bottom_r;
  logic        [             7:0] level_r;
  logic signed [             4:0] chroma_offset_r;
  logic                           deblock_disable_r;
  logic                           idr_pic_id_r;
  logic        [       DIM_W-1:0] pad_width;
  logic        [       DIM_W-1:0] pad_height;

  field_kind_e                    kind;
  field_t                         field;
  logic        [             7:0] raw_byte;
  logic                           can_emit;
  logic        [ACC_LENGTH_W-1:0] align_length;
  logic        [       ACC_W-1:0] placed;
  logic                           unused_inputs;

  // exp-golomb codes, value right aligned, leading zeros given by the length
  function automatic field_t ue(input logic [UE_VALUE_W-1:0] value);
    logic   [UE_VALUE_W:0] code;
    field_t                result;
    code          = {1'b0, value} + 1'b1;
    result.value  = FIELD_W'(code);
    result.length = FIELD_LENGTH_W'(1);
    for (int position = 1; position <= UE_VALUE_W; position++) begin
      if (code[position]) begin
        result.length = FIELD_LENGTH_W'(2 * position + 1);
      end
    end
    return result;
  endfunction

  function automatic field_t se(input logic signed [6:0] value);
    logic [6:0] magnitude;
    magnitude = value[6] ? 7'(-value) : 7'(value);
    if (value > 0) begin
      return ue(UE_VALUE_W'({magnitude, 1'b0} - 1'b1));
    end
    return ue(UE_VALUE_W'({magnitude, 1'b0}));
  endfunction

  function automatic field_t bits(input logic [FIELD_LENGTH_W-1:0] length,
                                  input logic [FIELD_W-1:0] value);
    field_t result;
    result.length = length;
    result.value  = value;
    return result;
  endfunction

  assign pad_width  = {i_job.width_mbs, 4'b0000} - i_job.width;
  assign pad_height = {i_job.height_mbs, 4'b0000} - i_job.height;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      slice_r           <= i_slice;
      width_mbs_r       <= i_job.width_mbs;
      height_mbs_r      <= i_job.height_mbs;
      crop_right_r      <= 4'(pad_width >> 1);
      crop_bottom_r     <= 4'(pad_height >> 1);
      level_r           <= i_job.level_idc;
      chroma_offset_r   <= i_job.chroma_qp_offset;
      deblock_disable_r <= i_job.deblock_disable;
      idr_pic_id_r      <= i_job.idr_pic_id;
    end
  end

  // field of each step
  always_comb begin
    kind     = FIELD_BITS;
    field    = bits(0, '0);
    raw_byte = 8'h00;
    unique case (step_r)
      ST_SPS_CODE0, ST_SPS_CODE1, ST_SPS_CODE2, ST_PPS_CODE0, ST_PPS_CODE1, ST_PPS_CODE2,
      ST_SLICE_CODE0, ST_SLICE_CODE1, ST_SLICE_CODE2: begin
        kind = FIELD_RAW;
      end
      ST_SPS_CODE3, ST_PPS_CODE3, ST_SLICE_CODE3: begin
        kind     = FIELD_RAW;
        raw_byte = 8'h01;
      end
      ST_SPS_NAL: begin
        kind     = FIELD_RAW;
        raw_byte = NAL_SPS;
      end
      ST_PPS_NAL: begin
        kind     = FIELD_RAW;
        raw_byte = NAL_PPS;
      end
      ST_SLICE_NAL: begin
        kind     = FIELD_RAW;
        raw_byte = NAL_IDR;
      end
      // profile_idc 100, constraint flags and reserved bits zero
      ST_SPS_PROFILE: field = bits(16, FIELD_W'(16'h6400));
      ST_SPS_LEVEL: field = bits(8, FIELD_W'(level_r));
      // sps id 0, 4:2:0, 8 bits, no bypass, no scaling lists, frame_num in 4 bits,
      // poc type 2, no reference frames, no gaps
      ST_SPS_FIXED: field = bits(14, FIELD_W'(14'b1_010_1_1_0_0_1_011_1_0));
      ST_SPS_WIDTH: field = ue(UE_VALUE_W'(width_mbs_r - 1'b1));
      ST_SPS_HEIGHT: field = ue(UE_VALUE_W'(height_mbs_r - 1'b1));
      // frame_mbs_only, direct_8x8_inference, frame_cropping_flag
      ST_SPS_FLAGS:
      field = bits(3, FIELD_W'({2'b11, (crop_right_r != '0) || (crop_bottom_r != '0)}));
      ST_SPS_CROP_LEFT, ST_SPS_CROP_TOP: field = ue('0);
      ST_SPS_CROP_RIGHT: field = ue(UE_VALUE_W'(crop_right_r));
      ST_SPS_CROP_BOTTOM: field = ue(UE_VALUE_W'(crop_bottom_r));
      // no vui, then the stop bit
      ST_SPS_TRAILING: field = bits(2, FIELD_W'(2'b01));
      ST_SPS_ALIGN, ST_PPS_ALIGN: kind = FIELD_ALIGN_ZEROS;
      // pps and sps id 0, cabac, one slice group, one reference each way, no weighting,
      // pic_init_qp and pic_init_qs at 26
      ST_PPS_FIXED: field = bits(12, FIELD_W'(12'b1_1_1_0_1_1_1_0_00_1_1));
      ST_PPS_CHROMA, ST_PPS_CHROMA_SECOND: field = se(7'(chroma_offset_r));
      // deblocking control present, no constrained intra, no redundant count, 8x8 transform,
      // no scaling matrix
      ST_PPS_FLAGS: field = bits(5, FIELD_W'(5'b1_0_0_1_0));
      ST_PPS_TRAILING: field = bits(1, FIELD_W'(1'b1));
      ST_SLICE_FIRST_MB: field = ue(slice_r.first_mb);
      // slice_type 7, pps id 0, frame_num 0
      ST_SLICE_FIXED: field = bits(12, FIELD_W'(12'b0001000_1_0000));
      ST_SLICE_IDR: field = ue(UE_VALUE_W'(idr_pic_id_r));
      ST_SLICE_MARKING: field = bits(2, '0);
      ST_SLICE_QP: field = se(7'($signed({1'b0, slice_r.slice_qp}) - 7'sd26));
      // idc 1 is ue 010, idc 0 is ue 1 followed by both offsets at se 1
      ST_SLICE_DEBLOCK:
      field = deblock_disable_r ? bits(3, FIELD_W'(3'b010)) : bits(3, FIELD_W'(3'b111));
      ST_SLICE_ALIGN: kind = FIELD_ALIGN_ONES;
      default: ;
    endcase
  end

  assign can_emit = !out_valid_r || i_ready;
  assign align_length = ACC_LENGTH_W'(3'(4'd8 - 4'(acc_length_r)));
  assign placed = {field.value << (FIELD_LENGTH_W'(FIELD_W) - field.length), 8'b0} >> acc_length_r;

  // bit writer, oldest bit at the top
  always_comb begin
    step_nxt        = step_r;
    acc_nxt         = acc_r;
    acc_length_nxt  = acc_length_r;
    frame_start_nxt = frame_start_r;
    vcl_nxt         = vcl_r;
    out_valid_nxt   = out_valid_r && !i_ready;
    out_nxt         = out_r;
    acc_load        = 1'b0;

    if (acc_length_r >= ACC_LENGTH_W'(8)) begin
      if (can_emit) begin
        out_valid_nxt   = 1'b1;
        out_nxt         = '0;
        out_nxt.count   = 2'd1;
        out_nxt.data[0] = acc_r[ACC_W-1-:8];
        out_nxt.vcl     = vcl_r;
        out_nxt.job     = slice_r.job;
        acc_nxt         = acc_r << 8;
        acc_load        = 1'b1;
        acc_length_nxt  = acc_length_r - ACC_LENGTH_W'(8);
      end
    end else if (step_r != ST_IDLE) begin
      unique case (kind)
        FIELD_RAW: begin
          if (can_emit) begin
            out_valid_nxt       = 1'b1;
            out_nxt             = '0;
            out_nxt.count       = 2'd1;
            out_nxt.data[0]     = raw_byte;
            out_nxt.raw         = 1'b1;
            out_nxt.frame_start = frame_start_r;
            out_nxt.vcl         = step_r == ST_SLICE_NAL;
            out_nxt.job         = slice_r.job;
            frame_start_nxt     = 1'b0;
            vcl_nxt             = step_r == ST_SLICE_NAL;
            step_nxt            = step_e'(step_r + 1'b1);
          end
        end
        FIELD_ALIGN_ZEROS: begin
          acc_length_nxt = acc_length_r + align_length;
          step_nxt       = (step_r == ST_SPS_ALIGN) ? ST_PPS_CODE0 : ST_SLICE_CODE0;
        end
        FIELD_ALIGN_ONES: begin
          acc_nxt        = acc_r | ~({ACC_W{1'b1}} >> align_length) >> acc_length_r;
          acc_load       = 1'b1;
          acc_length_nxt = acc_length_r + align_length;
          step_nxt       = ST_IDLE;
        end
        default: begin
          acc_nxt        = acc_r | placed;
          acc_load       = 1'b1;
          acc_length_nxt = acc_length_r + ACC_LENGTH_W'(field.length);
          step_nxt       = step_e'(step_r + 1'b1);
          if (step_r == ST_SPS_FLAGS && !field.value[0]) begin
            step_nxt = ST_SPS_TRAILING;
          end
        end
      endcase
    end

    // The start is applied last, to a generator that is idle, and o_busy reads the step from
    // before it. No path then runs from the coder's item through the header steps to o_busy.
    step_run = step_nxt;
    if (i_start) begin
      step_nxt        = i_slice.first_in_frame ? ST_SPS_CODE0 : ST_SLICE_CODE0;
      frame_start_nxt = i_slice.first_in_frame;
      vcl_nxt         = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_r        <= ST_IDLE;
      acc_length_r  <= '0;
      frame_start_r <= 1'b0;
      vcl_r         <= 1'b0;
      out_valid_r   <= 1'b0;
    end else begin
      step_r        <= step_nxt;
      acc_length_r  <= acc_length_nxt;
      frame_start_r <= frame_start_nxt;
      vcl_r         <= vcl_nxt;
      out_valid_r   <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_r <= '0;
    end else if (acc_load) begin
      acc_r <= acc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid_nxt && can_emit) begin
      out_r <= out_nxt;
    end
  end

  assign o_valid = out_valid_r;
  assign o_bytes = out_r;
  assign unused_inputs = ^{i_job, slice_r.first_in_frame, slice_r.last_in_frame};
  assign o_idle = (step_r == ST_IDLE) && (acc_length_r == '0) && !out_valid_r;

  // a byte waiting for the escape stage needs no clock
  assign o_busy        = i_start || acc_load || (step_run != step_r)
                         || (acc_length_nxt != acc_length_r) || (out_valid_nxt != out_valid_r)
                         || (out_valid_nxt && can_emit);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> o_idle)
  else $error("header started while the previous one is written");

  a_raw_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (step_r != ST_IDLE) && (kind == FIELD_RAW) && (acc_length_r < ACC_LENGTH_W'(8)) |-> acc_length_r == '0)
  else $error("start code or nal header off the byte grid");

  a_acc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) 32'(acc_length_r) <= ACC_W)
  else $error("header bit writer overflow");

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_valid && !i_ready |=> o_valid && $stable(
      o_bytes
  ))
  else $error("header byte changed while stalled");
`endif

endmodule
