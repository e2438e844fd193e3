module tb_nal;
  import alr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned FULL_HOLD_CYCLES = 6000;
  localparam int unsigned CAP_HOLD_CYCLES = 400;

  typedef enum {
    CUT_BURSTS,
    CUT_ERROR,
    CUT_ABORT_ERROR,
    CUT_FULL,
    CUT_PADDING
  } cut_e;

  // every macroblock of a slice ends with a mark after mark_bytes[j] data bytes
  class slice_plan;
    int     first_mb;
    int     qp;
    int     bin_total;
    int     header_bytes;
    int     mbs;
    byte    data         [$];
    int     mark_bytes   [$];
    longint mark_tail    [$];
    longint mark_bins    [$];
  endclass

  class frame_plan;
    string     name;
    int        job;
    int        width;
    int        height;
    int        width_mbs;
    int        height_mbs;
    int        chroma_offset;
    int        deblock_disable;
    int        level;
    int        idr;
    bit        cap_reached;
    int        stream_first;
    int        stream_length;
    int        parameter_bytes;
    slice_plan slices          [$];
  endclass

  // a stream count as received, with the macroblock it belongs to
  class cap_record;
    frame_plan  frame;
    int         slice;
    int         mark;
    cap_count_t count;
  endclass

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            flush = 1'b0;
  logic                            idle;
  logic                            busy;
  job_t          [  JOB_SLOTS-1:0] jobs = '0;
  logic                            out_valid = 1'b0;
  logic                            out_ready;
  out_item_t                       out_item = '0;
  logic          [     ADDR_W-1:0] ring_base = 32'h0001_0fc0;
  logic          [           31:0] ring_size = 32'd4096;
  logic                            ring_restart = 1'b0;
  logic          [           31:0] rdptr;
  logic                            rdptr_write;
  logic          [           31:0] host_rdptr;
  logic                            host_rdptr_moved;
  int unsigned                     host_hold;
  logic          [           31:0] wrptr;
  logic                            report_valid;
  frame_report_t                   report;
  logic                            write_error;
  logic                            cap_valid;
  logic                            cap_ready = 1'b0;
  cap_count_t                      cap;
  logic          [  JOB_SLOTS-1:0] cap_reached = '0;
  logic                            awvalid;
  logic                            awready;
  logic          [   AXI_ID_W-1:0] awid;
  logic          [     ADDR_W-1:0] awaddr;
  logic          [  AXI_LEN_W-1:0] awlen;
  logic          [            2:0] awsize;
  logic          [            1:0] awburst;
  logic          [            3:0] awcache;
  logic          [            2:0] awprot;
  logic                            wvalid;
  logic                            wready;
  logic          [  WR_DATA_W-1:0] wdata;
  logic          [WR_DATA_W/8-1:0] wstrb;
  logic                            wlast;
  logic                            bvalid;
  logic                            bready;
  logic          [   AXI_ID_W-1:0] bid;
  logic          [            1:0] bresp;

  // the same unit on a clock gated by its busy
  logic                            gated_clk;
  logic                            gated_idle;
  logic                            gated_busy;
  logic                            gated_out_ready;
  logic          [           31:0] gated_wrptr;
  logic                            gated_report_valid;
  frame_report_t                   gated_report;
  logic                            gated_write_error;
  logic                            gated_cap_valid;
  cap_count_t                      gated_cap;
  logic                            gated_awvalid;
  logic          [     ADDR_W-1:0] gated_awaddr;
  logic          [  AXI_LEN_W-1:0] gated_awlen;
  logic                            gated_wvalid;
  logic          [  WR_DATA_W-1:0] gated_wdata;
  logic          [WR_DATA_W/8-1:0] gated_wstrb;
  logic                            gated_wlast;
  logic                            gated_bready;

  always #1 clk = !clk;

  alr_nal u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_flush           (flush),
      .o_idle            (idle),
      .o_busy            (busy),
      .i_jobs            (jobs),
      .i_out_valid       (out_valid),
      .o_out_ready       (out_ready),
      .i_out_item        (out_item),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_rdptr      (host_rdptr),
      .i_ring_rdptr_moved(host_rdptr_moved),
      .i_ring_restart    (ring_restart),
      .o_ring_wrptr      (wrptr),
      .o_report_valid    (report_valid),
      .o_report          (report),
      .o_write_error     (write_error),
      .o_cap_valid       (cap_valid),
      .i_cap_ready       (cap_ready),
      .o_cap             (cap),
      .i_cap_reached     (cap_reached),
      .o_awvalid         (awvalid),
      .i_awready         (awready),
      .o_awid            (awid),
      .o_awaddr          (awaddr),
      .o_awlen           (awlen),
      .o_awsize          (awsize),
      .o_awburst         (awburst),
      .o_awcache         (awcache),
      .o_awprot          (awprot),
      .o_wvalid          (wvalid),
      .i_wready          (wready),
      .o_wdata           (wdata),
      .o_wstrb           (wstrb),
      .o_wlast           (wlast),
      .i_bvalid          (bvalid),
      .o_bready          (bready),
      .i_bid             (bid),
      .i_bresp           (bresp)
  );

  alr_axi_wr_ring u_ring (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ring_base  (ring_base),
      .i_ring_size  (ring_size),
      .i_wrptr      (wrptr),
      .o_rdptr      (rdptr),
      .o_rdptr_write(rdptr_write),
      .i_awvalid    (awvalid),
      .o_awready    (awready),
      .i_awid       (awid),
      .i_awaddr     (awaddr),
      .i_awlen      (awlen),
      .i_awsize     (awsize),
      .i_awburst    (awburst),
      .i_awcache    (awcache),
      .i_awprot     (awprot),
      .i_wvalid     (wvalid),
      .o_wready     (wready),
      .i_wdata      (wdata),
      .i_wstrb      (wstrb),
      .i_wlast      (wlast),
      .o_bvalid     (bvalid),
      .i_bready     (bready),
      .o_bid        (bid),
      .o_bresp      (bresp)
  );

  // expected stream and reports
  byte           expect_stream       [$];
  int            expect_index = 0;
  frame_report_t expect_reports      [$];
  string         expect_fields       [$];
  longint        stream_offset = 0;
  bit            checking = 1'b1;
  bit            recording = 1'b1;
  int            recorded_fields = 0;
  byte           recorded            [$];
  byte           carry_data          [$];
  int            frame_count = 0;
  int            idr_toggle = 0;
  int            errors = 0;
  int            reports_seen = 0;
  int            error_pulses = 0;
  int            error_responses = 0;
  int            abort_errors = 0;
  bit            error_taken = 1'b0;
  int            stall_percent = 20;
  bit            stop_driving = 1'b0;
  bit            driving = 1'b0;
  bit            no_gap = 1'b0;
  bit            item_taken;
  longint        cycle = 0;
  byte           host_stream         [$];
  cap_record     pending_marks       [$];
  cap_record     received_caps       [$];
  int            caps_checked = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  alr_clk_gate u_gate (
      .i_clk  (clk),
      .i_en   (gated_busy | flush),
      .i_rst_n(rst_n),
      .o_clk  (gated_clk)
  );

  alr_nal gated (
      .i_clk             (gated_clk),
      .i_rst_n           (rst_n),
      .i_flush           (flush),
      .o_idle            (gated_idle),
      .o_busy            (gated_busy),
      .i_jobs            (jobs),
      .i_out_valid       (out_valid),
      .o_out_ready       (gated_out_ready),
      .i_out_item        (out_item),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_rdptr      (host_rdptr),
      .i_ring_rdptr_moved(host_rdptr_moved),
      .i_ring_restart    (ring_restart),
      .o_ring_wrptr      (gated_wrptr),
      .o_report_valid    (gated_report_valid),
      .o_report          (gated_report),
      .o_write_error     (gated_write_error),
      .o_cap_valid       (gated_cap_valid),
      .i_cap_ready       (cap_ready),
      .o_cap             (gated_cap),
      .i_cap_reached     (cap_reached),
      .o_awvalid         (gated_awvalid),
      .i_awready         (awready),
      .o_awid            (),
      .o_awaddr          (gated_awaddr),
      .o_awlen           (gated_awlen),
      .o_awsize          (),
      .o_awburst         (),
      .o_awcache         (),
      .o_awprot          (),
      .o_wvalid          (gated_wvalid),
      .i_wready          (wready),
      .o_wdata           (gated_wdata),
      .o_wstrb           (gated_wstrb),
      .o_wlast           (gated_wlast),
      .i_bvalid          (bvalid),
      .o_bready          (gated_bready),
      .i_bid             (bid),
      .i_bresp           (bresp)
  );

  // The host publishes its read pointer after random holds of up to 40 cycles, so a chunk that
  // waits for ring space often sees one move and then none. As in alr_regs, the move pulse is
  // high in the first cycle that shows a new value, and a reset clears it.
  always @(posedge clk) begin
    if (!rst_n) begin
      host_rdptr       <= rdptr;
      host_rdptr_moved <= 1'b0;
      host_hold        <= 0;
    end else if (ring_restart) begin
      host_rdptr       <= rdptr;
      host_rdptr_moved <= rdptr != host_rdptr;
      host_hold        <= 0;
    end else if (host_hold != 0) begin
      host_rdptr_moved <= 1'b0;
      host_hold        <= host_hold - 1;
    end else begin
      host_rdptr       <= rdptr;
      host_rdptr_moved <= rdptr != host_rdptr;
      host_hold        <= $urandom_range(0, 40);
    end
  end

  // a gated clock must never change what the unit does
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (gated_idle != idle || gated_busy != busy || gated_out_ready != out_ready
          || gated_wrptr != wrptr || gated_report_valid != report_valid
          || gated_write_error != write_error || gated_awvalid != awvalid
          || gated_wvalid != wvalid || gated_bready != bready
          || gated_cap_valid != cap_valid || (cap_valid && gated_cap != cap)
          || (report_valid && gated_report != report)
          || (awvalid && (gated_awaddr != awaddr || gated_awlen != awlen))
          || (wvalid && (gated_wdata != wdata || gated_wstrb != wstrb || gated_wlast != wlast)))
      begin
        fail($sformatf("cycle %0d: gated unit differs from the unit on the free clock", cycle));
      end
    end
  end

  // bit writer of the expected headers
  function automatic void put_bits(ref bit bits[$], input longint value, input int length);
    for (int index = length - 1; index >= 0; index--) bits.push_back(value[index]);
  endfunction

  function automatic void put_ue(ref bit bits[$], input longint value);
    longint code = value + 1;
    int     zeros = 0;
    while ((code >> (zeros + 1)) != 0) zeros++;
    put_bits(bits, 0, zeros);
    put_bits(bits, code, zeros + 1);
  endfunction

  function automatic void put_se(ref bit bits[$], input int value);
    put_ue(bits, value > 0 ? 2 * value - 1 : -2 * value);
  endfunction

  function automatic void bits_to_bytes(ref bit bits[$], ref byte bytes[$]);
    for (int index = 0; index < bits.size(); index += 8) begin
      byte value = 0;
      for (int bit_index = 0; bit_index < 8; bit_index++)
      value = (value << 1) | bits[index+bit_index];
      bytes.push_back(value);
    end
  endfunction

  // start code, nal header and the escaped payload
  function automatic int put_nal(ref byte stream[$], input byte header, ref byte payload[$]);
    int zeros = 0;
    int length = 1;
    stream.push_back(8'h00);
    stream.push_back(8'h00);
    stream.push_back(8'h00);
    stream.push_back(8'h01);
    stream.push_back(header);
    foreach (payload[index]) begin
      if (zeros == 2 && payload[index] <= 8'h03) begin
        stream.push_back(8'h03);
        length++;
        zeros = 0;
      end
      stream.push_back(payload[index]);
      length++;
      zeros = (payload[index] == 0) ? ((zeros == 2) ? 2 : zeros + 1) : 0;
    end
    return length;
  endfunction

  // slice header and coder data, before escaping
  function automatic void slice_payload(frame_plan frame, slice_plan slice, ref byte payload[$]);
    bit bits[$];
    put_ue(bits, slice.first_mb);
    put_ue(bits, 7);
    put_ue(bits, 0);
    put_bits(bits, 0, 4);
    put_ue(bits, frame.idr);
    put_bits(bits, 0, 2);
    put_se(bits, slice.qp - 26);
    put_ue(bits, frame.deblock_disable);
    if (!frame.deblock_disable) begin
      put_se(bits, 0);
      put_se(bits, 0);
    end
    while (bits.size() % 8 != 0) put_bits(bits, 1, 1);
    payload.delete();
    bits_to_bytes(bits, payload);
    slice.header_bytes = payload.size();
    foreach (slice.data[byte_index]) payload.push_back(slice.data[byte_index]);
  endfunction

  function automatic void expect_frame(frame_plan frame, bit with_report);
    bit            bits                                                     [$];
    byte           payload                                                  [$];
    byte           stream                                                   [$];
    string         fields;
    longint        bin_total = 0;
    longint        vcl = 0;
    longint        excess;
    int            crop_right = (16 * frame.width_mbs - frame.width) / 2;
    int            crop_bottom = (16 * frame.height_mbs - frame.height) / 2;
    int            cropping = (crop_right != 0) || (crop_bottom != 0);
    frame_report_t record;

    // sequence parameter set
    bits.delete();
    put_bits(bits, 100, 8);
    put_bits(bits, 0, 8);
    put_bits(bits, frame.level, 8);
    put_ue(bits, 0);
    put_ue(bits, 1);
    put_ue(bits, 0);
    put_ue(bits, 0);
    put_bits(bits, 0, 2);
    put_ue(bits, 0);
    put_ue(bits, 2);
    put_ue(bits, 0);
    put_bits(bits, 0, 1);
    put_ue(bits, frame.width_mbs - 1);
    put_ue(bits, frame.height_mbs - 1);
    put_bits(bits, 3, 2);
    put_bits(bits, cropping, 1);
    if (cropping) begin
      put_ue(bits, 0);
      put_ue(bits, crop_right);
      put_ue(bits, 0);
      put_ue(bits, crop_bottom);
    end
    put_bits(bits, 0, 1);
    put_bits(bits, 1, 1);
    while (bits.size() % 8 != 0) put_bits(bits, 0, 1);
    payload.delete();
    bits_to_bytes(bits, payload);
    void'(put_nal(stream, 8'h67, payload));
    fields = $sformatf(
        {
          "SPS forbidden_zero_bit=0 nal_ref_idc=3 nal_unit_type=7 profile_idc=100",
          " constraint_set0_flag=0 constraint_set1_flag=0 constraint_set2_flag=0",
          " constraint_set3_flag=0 constraint_set4_flag=0 constraint_set5_flag=0",
          " reserved_zero_2bits=0 level_idc=%0d seq_parameter_set_id=0 chroma_format_idc=1",
          " bit_depth_luma_minus8=0 bit_depth_chroma_minus8=0",
          " qpprime_y_zero_transform_bypass_flag=0 seq_scaling_matrix_present_flag=0",
          " log2_max_frame_num_minus4=0 pic_order_cnt_type=2 max_num_ref_frames=0",
          " gaps_in_frame_num_allowed_flag=0 pic_width_in_mbs_minus1=%0d",
          " pic_height_in_map_units_minus1=%0d frame_mbs_only_flag=1",
          " direct_8x8_inference_flag=1 frame_cropping_flag=%0d"
        },
        frame.level,
        frame.width_mbs - 1,
        frame.height_mbs - 1,
        cropping
    );
    if (cropping) begin
      fields = {
        fields,
        $sformatf(
            {
              " frame_crop_left_offset=0 frame_crop_right_offset=%0d",
              " frame_crop_top_offset=0 frame_crop_bottom_offset=%0d"
            },
            crop_right,
            crop_bottom
        )
      };
    end
    expect_fields.push_back({fields, " vui_parameters_present_flag=0"});

    // picture parameter set
    bits.delete();
    put_ue(bits, 0);
    put_ue(bits, 0);
    put_bits(bits, 1, 1);
    put_bits(bits, 0, 1);
    put_ue(bits, 0);
    put_ue(bits, 0);
    put_ue(bits, 0);
    put_bits(bits, 0, 3);
    put_se(bits, 0);
    put_se(bits, 0);
    put_se(bits, frame.chroma_offset);
    put_bits(bits, 4'b1001, 4);
    put_bits(bits, 0, 1);
    put_se(bits, frame.chroma_offset);
    put_bits(bits, 1, 1);
    while (bits.size() % 8 != 0) put_bits(bits, 0, 1);
    payload.delete();
    bits_to_bytes(bits, payload);
    void'(put_nal(stream, 8'h68, payload));
    expect_fields.push_back($sformatf(
                            {
                              "PPS forbidden_zero_bit=0 nal_ref_idc=3 nal_unit_type=8",
                              " pic_parameter_set_id=0 seq_parameter_set_id=0",
                              " entropy_coding_mode_flag=1",
                              " bottom_field_pic_order_in_frame_present_flag=0",
                              " num_slice_groups_minus1=0 num_ref_idx_l0_default_active_minus1=0",
                              " num_ref_idx_l1_default_active_minus1=0 weighted_pred_flag=0",
                              " weighted_bipred_idc=0 pic_init_qp_minus26=0 pic_init_qs_minus26=0",
                              " chroma_qp_index_offset=%0d deblocking_filter_control_present_flag=1",
                              " constrained_intra_pred_flag=0 redundant_pic_cnt_present_flag=0",
                              " transform_8x8_mode_flag=1 pic_scaling_matrix_present_flag=0",
                              " second_chroma_qp_index_offset=%0d"
                            },
                            frame.chroma_offset,
                            frame.chroma_offset
                            ));
    frame.parameter_bytes = stream.size();

    // slices
    foreach (frame.slices[index]) begin
      slice_plan slice = frame.slices[index];
      slice_payload(frame, slice, payload);
      vcl += put_nal(stream, 8'h65, payload);
      bin_total += slice.bin_total;
      fields = $sformatf(
          {
            "SLICE forbidden_zero_bit=0 nal_ref_idc=3 nal_unit_type=5 first_mb_in_slice=%0d",
            " slice_type=7 pic_parameter_set_id=0 frame_num=0 idr_pic_id=%0d",
            " no_output_of_prior_pics_flag=0 long_term_reference_flag=0",
            " slice_qp_delta=%0d disable_deblocking_filter_idc=%0d"
          },
          slice.first_mb,
          frame.idr,
          slice.qp - 26,
          frame.deblock_disable
      );
      if (!frame.deblock_disable)
        fields = {fields, " slice_alpha_c0_offset_div2=0 slice_beta_offset_div2=0"};
      expect_fields.push_back(fields);
    end

    // cabac_zero_words, each one escaped to 00 00 03
    excess = 3 * bin_total - 32 * vcl - 288 * longint'(frame.width_mbs * frame.height_mbs);
    while (excess > 0) begin
      stream.push_back(8'h00);
      stream.push_back(8'h00);
      stream.push_back(8'h03);
      excess -= 96;
    end

    record.job          = JOB_W'(frame.job);
    record.start_offset = 32'(stream_offset);
    record.bytes        = stream.size();
    record.status       = frame.cap_reached ? FRAME_CAP_REACHED : FRAME_COMPLETE;
    if (with_report) expect_reports.push_back(record);
    frame.stream_first  = expect_stream.size();
    frame.stream_length = stream.size();
    stream_offset       = (stream_offset + stream.size()) % longint'(ring_size);
    foreach (stream[index]) expect_stream.push_back(stream[index]);
  endfunction

  // coder data with the zero patterns that need escaping, ending in a nonzero byte
  function automatic void fill_data(slice_plan slice, int length);
    slice.data.delete();
    if ($urandom_range(3) == 0) begin
      slice.data.push_back(8'h00);
      slice.data.push_back(8'h00);
      slice.data.push_back(8'($urandom_range(3)));
    end
    while (slice.data.size() < length) begin
      case ($urandom_range(
          5
      ))
        0: begin
          slice.data.push_back(8'h00);
          slice.data.push_back(8'h00);
          slice.data.push_back(8'($urandom_range(3)));
        end
        1: repeat (2 + $urandom_range(9)) slice.data.push_back(8'h00);
        default: slice.data.push_back(8'($urandom));
      endcase
    end
    if (slice.data[slice.data.size()-1] == 0) slice.data.push_back(8'h80);
  endfunction

  // Marks have random positions in the data and random tails, which alr_nal passes on. The
  // last one follows the last byte.
  function automatic void plan_marks(slice_plan slice);
    int     mbs = slice.mbs;
    int     position = 0;
    longint bin_sum = 0;
    slice.mark_bytes.delete();
    slice.mark_tail.delete();
    slice.mark_bins.delete();
    for (int mb = 0; mb < mbs - 1; mb++) begin
      if ($urandom_range(3) != 0) begin
        position += $urandom_range(2 * slice.data.size() / mbs + 2);
      end
      if (position > slice.data.size()) position = slice.data.size();
      bin_sum += $urandom_range(2 * slice.bin_total / mbs + 1);
      if (bin_sum > slice.bin_total) bin_sum = slice.bin_total;
      slice.mark_bytes.push_back(position);
      slice.mark_bins.push_back(bin_sum);
      case ($urandom_range(
          9
      ))
        0: slice.mark_tail.push_back(longint'($urandom));
        1: slice.mark_tail.push_back(0);
        default: slice.mark_tail.push_back(longint'($urandom_range(7 + 64)));
      endcase
    end
    slice.mark_bytes.push_back(slice.data.size());
    slice.mark_bins.push_back(slice.bin_total);
    slice.mark_tail.push_back(0);
  endfunction

  function automatic frame_plan plan_frame(string name, int width, int height, int slice_mbs,
                                           int chroma_offset, int deblock_disable, int max_bytes);
    frame_plan frame = new();
    int        frame_mbs;
    frame.name            = name;
    frame.job             = frame_count % JOB_SLOTS;
    frame.width           = width;
    frame.height          = height;
    frame.width_mbs       = (width + 15) / 16;
    frame.height_mbs      = (height + 15) / 16;
    frame.chroma_offset   = chroma_offset;
    frame.deblock_disable = deblock_disable;
    frame.level           = 40 + $urandom_range(22);
    frame.idr             = idr_toggle;
    frame.cap_reached     = $urandom_range(2) == 0;
    idr_toggle ^= 1;
    frame_count++;
    frame_mbs = frame.width_mbs * frame.height_mbs;
    for (int first = 0; first < frame_mbs; first += slice_mbs) begin
      slice_plan slice = new();
      slice.first_mb = first;
      slice.qp       = $urandom_range(51);
      fill_data(slice, 1 + $urandom_range(max_bytes - 1));
      slice.bin_total = 8 * slice.data.size() + $urandom_range(100);
      slice.mbs       = (first + slice_mbs < frame_mbs) ? slice_mbs : frame_mbs - first;
      plan_marks(slice);
      frame.slices.push_back(slice);
    end
    return frame;
  endfunction

  // items from the coder, with random gaps
  task automatic send_item(out_item_t item);
    while (!no_gap && $urandom_range(99) < stall_percent) @(negedge clk);

    // an abort or reset can end while the gap runs, and the coder it stands for is flushed too
    if (stop_driving) begin
      item_taken = 1'b0;
      return;
    end
    no_gap    = 1'b0;
    out_item  = item;
    out_valid = 1'b1;
    forever begin
      @(posedge clk);
      item_taken = out_ready && rst_n;
      if (out_ready || stop_driving || !rst_n) break;
    end
    @(negedge clk);
    out_valid = 1'b0;
  endtask

  // inputs change on the falling edge only
  task automatic drive_frame(frame_plan frame, bit aligned = 1'b0);
    out_item_t item;
    driving = 1'b1;
    if (!aligned) @(negedge clk);
    jobs[frame.job].width            = DIM_W'(frame.width);
    jobs[frame.job].height           = DIM_W'(frame.height);
    jobs[frame.job].width_mbs        = MB_X_W'(frame.width_mbs);
    jobs[frame.job].height_mbs       = MB_Y_W'(frame.height_mbs);
    jobs[frame.job].frame_mbs        = MB_ADDR_W'(frame.width_mbs * frame.height_mbs);
    jobs[frame.job].chroma_qp_offset = 5'(frame.chroma_offset);
    jobs[frame.job].deblock_disable  = 1'(frame.deblock_disable);
    jobs[frame.job].level_idc        = 8'(frame.level);
    jobs[frame.job].idr_pic_id       = 1'(frame.idr);
    cap_reached[frame.job]           = 1'b0;
    foreach (frame.slices[index]) begin
      slice_plan slice = frame.slices[index];
      int        position = 0;
      int        mark = 0;
      int        count;
      item                      = '0;
      item.slice.job            = JOB_W'(frame.job);
      item.slice.first_mb       = MB_ADDR_W'(slice.first_mb);
      item.slice.slice_qp       = QP_W'(slice.qp);
      item.slice.first_in_frame = index == 0;
      item.slice.last_in_frame  = index == frame.slices.size() - 1;
      item.kind                 = OUT_SLICE_START;
      send_item(item);
      // rate control sets the flag of the job slot during the frame
      if (index == 0) cap_reached[frame.job] = frame.cap_reached;
      while ((position < slice.data.size() || mark < slice.mbs) && !stop_driving) begin
        count = (position + 1 < slice.data.size() && $urandom_range(2) != 0) ? 2 : 1;
        if (mark < slice.mbs && slice.mark_bytes[mark] - position <= count) begin
          count          = slice.mark_bytes[mark] - position;
          item.kind      = OUT_MB_MARK;
          item.mb_addr   = MB_ADDR_W'(slice.first_mb + mark);
          item.tail      = 32'(slice.mark_tail[mark]);
          item.bin_count = 32'(slice.mark_bins[mark]);
        end else begin
          item.kind = OUT_DATA;
        end
        item.count   = 2'(count);
        item.data[0] = (count > 0) ? slice.data[position] : 8'h00;
        item.data[1] = (count > 1) ? slice.data[position+1] : 8'h00;
        send_item(item);
        if (item.kind == OUT_MB_MARK && item_taken) begin
          cap_record record = new();
          record.frame = frame;
          record.slice = index;
          record.mark  = mark;
          pending_marks.push_back(record);
          mark++;
        end
        position += count;
      end
      if (stop_driving) break;
      item.kind      = OUT_SLICE_END;
      item.count     = '0;
      item.data      = '0;
      item.bin_count = 32'(slice.bin_total);
      send_item(item);
    end
    driving = 1'b0;
  endtask

  function automatic bit report_pending(int job);
    foreach (expect_reports[index]) begin
      if (int'(expect_reports[index].job) == job) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a job slot is used again only after the report of its previous frame
  task automatic run_frame(frame_plan frame);
    while (report_pending(frame.job)) @(posedge clk);
    $display("%0t: frame %0d %s, %0d slices", $time, frame_count, frame.name, frame.slices.size());
    expect_frame(frame, 1'b1);
    drive_frame(frame);
  endtask

  // host side checks
  task automatic check_stream();
    forever begin
      @(posedge clk);
      cycle++;
      while (u_ring.host_bytes.size() != 0 && checking) begin
        byte value = u_ring.host_bytes.pop_front();
        if (recording) recorded.push_back(value);
        host_stream.push_back(value);
        if (expect_index >= expect_stream.size()) begin
          fail($sformatf("host read byte %02h beyond the %0d expected", value, expect_stream.size()
               ));
        end else if (value != expect_stream[expect_index]) begin
          fail($sformatf(
               "stream byte %0d: %02h, expected %02h",
               expect_index,
               value,
               expect_stream[expect_index]
               ));
        end
        expect_index++;
      end
    end
  endtask

  task automatic check_reports();
    forever begin
      @(posedge clk);
      // outputs are undefined until the first clock edge in reset
      if (!rst_n) begin
        error_taken = 1'b0;
        continue;
      end

      // the error output follows each error response by one cycle
      if (write_error != error_taken) begin
        fail($sformatf(
             "cycle %0d: write error %0b after a response with error %0b",
             cycle,
             write_error,
             error_taken
             ));
      end
      if (write_error) error_pulses++;
      error_taken = bvalid && bready && bresp[1];
      if (error_taken) error_responses++;
      if (error_taken && flush) abort_errors++;
      if (report_valid) begin
        reports_seen++;
        if (expect_reports.size() == 0) begin
          fail($sformatf(
               "unexpected report job %0d offset %0d bytes %0d",
               report.job,
               report.start_offset,
               report.bytes
               ));
        end else begin
          frame_report_t want = expect_reports.pop_front();
          if (report != want) begin
            fail($sformatf(
                 "report job %0d offset %0d bytes %0d status %0d, expected %0d %0d %0d %0d",
                 report.job,
                 report.start_offset,
                 report.bytes,
                 report.status,
                 want.job,
                 want.start_offset,
                 want.bytes,
                 want.status
                 ));
          end
        end
      end
    end
  endtask

  // stream counts in the order of the marks taken, with random and long stalls
  task automatic drive_cap_ready();
    forever begin
      @(negedge clk);
      if ($urandom_range(499) == 0) begin
        cap_ready = 1'b0;
        repeat (CAP_HOLD_CYCLES) @(negedge clk);
      end
      cap_ready = $urandom_range(99) >= stall_percent;
    end
  endtask

  task automatic collect_caps();
    forever begin
      @(posedge clk);
      if (rst_n && !flush && cap_valid && cap_ready) begin
        if (pending_marks.size() == 0) begin
          fail($sformatf("stream count of job %0d mb %0d without a mark", cap.job, cap.mb_addr));
        end else begin
          cap_record record = pending_marks.pop_front();
          record.count = cap;
          received_caps.push_back(record);
        end
      end
    end
  endtask

  // marks of a cut frame may lose their counts
  task automatic forget_caps(frame_plan frame);
    cap_record kept[$];
    foreach (pending_marks[index]) begin
      if (pending_marks[index].frame != frame) kept.push_back(pending_marks[index]);
    end
    pending_marks = kept;
    kept.delete();
    foreach (received_caps[index]) begin
      if (received_caps[index].frame != frame) kept.push_back(received_caps[index]);
    end
    received_caps = kept;
  endtask

  // A(j) is found in the bytes the host read back: the position of the first byte of the
  // slice NAL unit that carries raw payload byte header + K(j), or of the 03 in front of it.
  task automatic check_cap(cap_record record);
    frame_plan  frame = record.frame;
    slice_plan  slice = frame.slices[record.slice];
    int         first = frame.stream_first;
    int         last = frame.stream_first + frame.stream_length;
    int         starts                                          [$];
    int         payload_first;
    int         payload_last;
    int         target;
    int         raw = 0;
    int         zeros = 0;
    int         found = -1;
    longint     bin_sum = 0;
    longint     nal_bytes;
    cap_count_t want;
    if (last > host_stream.size()) begin
      fail($sformatf("frame of job %0d not read back", frame.job));
      return;
    end
    for (int index = first; index + 3 < last; index++) begin
      if (host_stream[index] == 0 && host_stream[index+1] == 0 && host_stream[index+2] == 0
          && host_stream[index+3] == 1)
        starts.push_back(index);
    end
    if (starts.size() != 2 + frame.slices.size()) begin
      fail($sformatf("%0d start codes in a frame of %0d slices", starts.size(), frame.slices.size()
           ));
      return;
    end
    payload_first = starts[2+record.slice] + 5;
    payload_last  = (record.slice + 1 < frame.slices.size()) ? starts[3+record.slice] : last;
    target        = slice.header_bytes + slice.mark_bytes[record.mark];
    for (int index = payload_first; index < payload_last && found < 0; index++) begin
      if (zeros == 2 && host_stream[index] == 8'h03) begin
        if (raw == target) found = index;
        zeros = 0;
      end else begin
        if (raw == target) found = index;
        zeros = (host_stream[index] != 0) ? 0 : ((zeros == 2) ? 2 : zeros + 1);
        raw++;
      end
    end
    if (found < 0 && raw == target) found = payload_last;
    if (found < 0) begin
      fail($sformatf("raw byte %0d beyond slice %0d", target, record.slice));
      return;
    end
    for (int index = 0; index < record.slice; index++) bin_sum += frame.slices[index].bin_total;
    bin_sum += slice.mark_bins[record.mark];
    nal_bytes    = longint'(found - starts[2]) - 4 * (record.slice + 1);
    want.job     = JOB_W'(frame.job);
    want.mb_addr = MB_ADDR_W'(slice.first_mb + record.mark);
    want.bytes   = 32'(found - first);
    want.tail    = 32'(slice.mark_tail[record.mark]);
    want.excess  = CAP_EXCESS_W'(3 * bin_sum - 32 * nal_bytes);
    if (record.count != want) begin
      fail($sformatf(
           "count job %0d mb %0d: bytes %0d tail %0d excess %0d, expected job %0d mb %0d bytes %0d tail %0d excess %0d",
           record.count.job,
           record.count.mb_addr,
           record.count.bytes,
           record.count.tail,
           record.count.excess,
           want.job,
           want.mb_addr,
           want.bytes,
           want.tail,
           want.excess
           ));
    end
    caps_checked++;
  endtask

  task automatic check_caps();
    if (pending_marks.size() != 0) begin
      fail($sformatf("%0d marks without a stream count", pending_marks.size()));
      pending_marks.delete();
    end
    foreach (received_caps[index]) check_cap(received_caps[index]);
    received_caps.delete();
  endtask

  task automatic wait_drained();
    while (expect_index != expect_stream.size() || expect_reports.size() != 0 || !idle) begin
      @(posedge clk);
    end
    @(negedge clk);
    check_caps();
  endtask

  // abort as the register block runs it, flush until the unit has been idle for a cycle
  task automatic abort();
    stop_driving = 1'b1;
    @(negedge clk);
    flush = 1'b1;
    @(posedge clk);
    @(posedge clk);
    while (!idle) @(posedge clk);
    @(negedge clk);
    flush = 1'b0;
    while (driving) @(negedge clk);
    stop_driving = 1'b0;
  endtask

  // the bytes of a cut frame that the host has not yet read are skipped
  task automatic resume_after_cut();
    int unsigned checked_before;
    u_ring.discard();
    while (u_ring.host_bytes.size() != 0) @(posedge clk);
    @(negedge clk);
    checked_before = expect_index;
    while (expect_stream.size() > checked_before) void'(expect_stream.pop_back());
    stream_offset = longint'(wrptr);
    if (wrptr != u_ring.written_end) begin
      fail($sformatf(
           "write pointer %0d after the abort, last byte written ends at %0d",
           wrptr,
           u_ring.written_end
           ));
    end
  endtask

  task automatic wait_for_bursts();
    while (u_ring.address_queue.size() == 0 && u_ring.response_queue.size() == 0) @(posedge clk);
    repeat ($urandom_range(6)) @(posedge clk);
  endtask

  // a burst waits for ring space while the host reader is held
  task automatic wait_for_full();
    while (!(u_dut.u_axi.i_chunk_valid && !u_dut.u_axi.free_ok)) @(posedge clk);
    repeat ($urandom_range(50, 200)) @(posedge clk);
  endtask

  task automatic cut_frame(frame_plan frame, cut_e kind);
    $display("%0t: frame %0d %s, %0d slices, cut", $time, frame_count, frame.name,
             frame.slices.size());
    expect_frame(frame, 1'b0);
    fork
      drive_frame(frame);
    join_none
    case (kind)
      CUT_ERROR: begin
        wait_for_bursts();
        while (error_pulses == 0) @(posedge clk);
      end
      CUT_ABORT_ERROR: begin
        while (u_ring.address_queue.size() + u_ring.response_queue.size() < 3) @(posedge clk);
        u_ring.fail_pending();
      end
      CUT_FULL: wait_for_full();
      CUT_PADDING: while (u_dut.state_r != 3'd5) @(posedge clk);
      default: wait_for_bursts();
    endcase
    abort();
    forget_caps(frame);
  endtask

  // reset with bursts in flight, the next frame starts in the first cycle after it
  task automatic reset_frame(frame_plan frame, frame_plan next, bit at_full = 1'b0);
    $display("%0t: frame %0d %s, %0d slices, reset", $time, frame_count, frame.name,
             frame.slices.size());
    expect_frame(frame, 1'b0);
    fork
      drive_frame(frame);
    join_none
    if (at_full) wait_for_full();
    else wait_for_bursts();
    stop_driving = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    while (driving) @(negedge clk);
    stop_driving = 1'b0;
    repeat (2) @(negedge clk);
    forget_caps(frame);
    u_ring.host_bytes.delete();
    while (expect_stream.size() > expect_index) void'(expect_stream.pop_back());
    stream_offset = 0;
    $display("%0t: frame %0d %s, %0d slices", $time, frame_count, next.name, next.slices.size());
    expect_frame(next, 1'b1);
    rst_n  = 1'b1;
    no_gap = 1'b1;
    drive_frame(next, 1'b1);
  endtask

  initial begin
    string     root;
    string     build;
    string     stream_path;
    string     fields_path;
    int        fd;
    int        status;
    frame_plan frame;
    int        saved_stall;
    int        saved_latency;
    int        saved_latency_min;

    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("build=%s", build)) build = ".";
    void'($value$plusargs("stall=%d", stall_percent));
    u_ring.aw_stall = stall_percent;
    u_ring.w_stall  = stall_percent;
    u_ring.b_stall  = stall_percent;

    // coder bytes of the carry case from the reference coder
    fd              = $fopen({build, "/expect.txt"}, "r");
    if (fd != 0) begin
      string line;
      string hex;
      int    count;
      int    slices = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line[0] == "D") begin
          if (slices == 2) begin
            void'($sscanf(line, "D %d %s", count, hex));
            for (int index = 0; index < count; index++) begin
              byte value;
              void'($sscanf(hex.substr(2 * index, 2 * index + 1), "%h", value));
              carry_data.push_back(value);
            end
          end
          slices++;
        end
      end
      $fclose(fd);
    end
    if (carry_data.size() == 0) $fatal(1, "no carry case from the reference coder in %s", build);

    fork
      check_stream();
      check_reports();
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: %0d of %0d bytes, %0d reports", expect_index, expect_stream.size(),
               reports_seen);
      end
      drive_cap_ready();
      collect_caps();
    join_none

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // sizes, cropping, deblocking and chroma offsets, checked by ffmpeg below
    run_frame(plan_frame("16x16", 16, 16, 1, 0, 0, 200));
    run_frame(plan_frame("1920x1080", 1920, 1080, 2720, -12, 1, 400));
    run_frame(plan_frame("24x32", 24, 32, 1, 12, 0, 60));
    frame = plan_frame("7680x4320", 7680, 4320, 129599, 5, 1, 300);
    run_frame(frame);
    frame                = plan_frame("carry", 48, 32, 6, -3, 0, 10);
    frame.slices[0].data = carry_data;
    plan_marks(frame.slices[0]);
    run_frame(frame);
    // enough bin_sum for cabac_zero_words
    frame                     = plan_frame("zero words", 16, 16, 1, 0, 1, 40);
    frame.slices[0].bin_total = 3000;
    plan_marks(frame.slices[0]);
    run_frame(frame);

    // bin counts close to the padding threshold, for one and for a few words
    for (int bin_count = 700; bin_count <= 1500; bin_count += 40) begin
      frame                     = plan_frame("few zero words", 16, 16, 1, 0, 1, 40);
      frame.slices[0].bin_total = bin_count;
      plan_marks(frame.slices[0]);
      run_frame(frame);
    end
    for (int index = 0; index < 6; index++) begin
      run_frame(plan_frame(
                "small",
                16 * (1 + $urandom_range(
                    5
                )),
                16 * (1 + $urandom_range(
                    3
                )),
                1 + $urandom_range(
                    3
                ),
                $urandom_range(
                    24
                ) - 12,
                $urandom_range(
                    1
                ),
                200
                ));
    end
    wait_drained();
    recording       = 1'b0;
    recorded_fields = expect_fields.size();

    // full ring for thousands of cycles, then drained, with the coder side at full rate
    // the hold is twice the checked time, because filling the ring takes a random share of it
    saved_stall     = stall_percent;
    stall_percent   = 0;
    u_ring.hold(2 * FULL_HOLD_CYCLES);
    for (int index = 0; index < 5; index++) begin
      run_frame(plan_frame("fill", 64, 64, 4, 0, 0, 1200));
    end
    stall_percent = saved_stall;
    wait_drained();
    if (u_ring.full_cycles < FULL_HOLD_CYCLES / 2) begin
      fail($sformatf("ring full for only %0d cycles", u_ring.full_cycles));
    end

    // abort with bursts in flight
    cut_frame(plan_frame("aborted", 640, 480, 300, 0, 0, 1500), CUT_BURSTS);
    resume_after_cut();
    run_frame(plan_frame("after abort", 32, 32, 2, 1, 0, 300));
    wait_drained();

    // write errors on four bursts with slow responses, so that several arrive before and
    // during the abort that the first one starts
    saved_latency        = u_ring.b_latency;
    saved_latency_min    = u_ring.b_latency_min;
    u_ring.b_latency     = 1200;
    u_ring.b_latency_min = 600;
    error_pulses         = 0;
    error_responses      = 0;
    abort_errors         = 0;
    u_ring.inject_error(3, 4);
    cut_frame(plan_frame("write error", 640, 480, 300, 0, 1, 1500), CUT_ERROR);
    resume_after_cut();
    $display("%0d write error responses, %0d during the abort", error_responses, abort_errors);
    if (error_responses < 2) fail($sformatf("%0d write error responses", error_responses));
    if (error_pulses != error_responses) begin
      fail($sformatf("%0d write error pulses for %0d error responses", error_pulses, error_responses
           ));
    end
    u_ring.error_after = 0;
    run_frame(plan_frame("after error", 32, 16, 1, 0, 0, 300));
    wait_drained();

    // error responses only during an abort
    error_pulses    = 0;
    error_responses = 0;
    abort_errors    = 0;
    cut_frame(plan_frame("abort errors", 640, 480, 300, 0, 0, 1500), CUT_ABORT_ERROR);
    resume_after_cut();
    $display("%0d write error responses, %0d during the abort", error_responses, abort_errors);
    if (abort_errors < 2) begin
      fail($sformatf("%0d write error responses during the abort", abort_errors));
    end
    if (error_pulses != error_responses) begin
      fail($sformatf("%0d write error pulses for %0d error responses", error_pulses, error_responses
           ));
    end
    u_ring.b_latency     = saved_latency;
    u_ring.b_latency_min = saved_latency_min;
    run_frame(plan_frame("after abort errors", 32, 16, 1, 0, 0, 300));
    wait_drained();

    // reset with bursts in flight, then an item in the first cycle after it
    frame = plan_frame("reset", 640, 480, 300, 0, 0, 1500);
    reset_frame(frame, plan_frame("after reset", 48, 48, 3, 2, 1, 300));
    wait_drained();

    // abort, and then reset, while a burst waits for space in a held ring
    u_ring.hold(FULL_HOLD_CYCLES * 100);
    cut_frame(plan_frame("full abort", 1920, 1080, 300, 0, 0, 1500), CUT_FULL);
    u_ring.hold(0);
    resume_after_cut();
    run_frame(plan_frame("after full abort", 32, 32, 2, 1, 0, 300));
    wait_drained();
    u_ring.hold(FULL_HOLD_CYCLES * 100);
    frame = plan_frame("full reset", 1920, 1080, 300, 0, 0, 1500);
    reset_frame(frame, plan_frame("after full reset", 48, 32, 3, 0, 1, 300), 1'b1);
    wait_drained();

    // abort during cabac_zero_word padding
    frame                     = plan_frame("padding abort", 16, 16, 1, 0, 1, 40);
    frame.slices[0].bin_total = 20000;
    plan_marks(frame.slices[0]);
    cut_frame(frame, CUT_PADDING);
    resume_after_cut();
    run_frame(plan_frame("after padding abort", 32, 16, 1, 0, 0, 300));
    wait_drained();

    // new ring over many 4 KB pages
    @(negedge clk);
    ring_base    = 32'h0002_0040;
    ring_size    = 32'd16384;
    ring_restart = 1'b1;
    @(negedge clk);
    ring_restart = 1'b0;
    u_ring.restart();
    stream_offset = 0;
    for (int index = 0; index < 4; index++) begin
      run_frame(plan_frame("large ring", 320, 240, 100, 0, index % 2, 2000));
    end
    wait_drained();

    // a bin count 48 above the padding threshold of a one-macroblock frame, so exactly one
    // cabac_zero_word follows
    begin
      byte scratch     [$];
      byte payload     [$];
      int  slice_bytes;
      frame = plan_frame("one zero word", 16, 16, 1, 0, 1, 40);
      slice_payload(frame, frame.slices[0], payload);
      slice_bytes               = put_nal(scratch, 8'h65, payload);
      frame.slices[0].bin_total = (32 * slice_bytes + 288 + 48) / 3;
      plan_marks(frame.slices[0]);
      run_frame(frame);
      wait_drained();
    end

    // header check by ffmpeg on the bytes of the first part
    stream_path = {build, "/collected.264"};
    fields_path = {build, "/fields.txt"};
    fd          = $fopen(stream_path, "wb");
    foreach (recorded[index]) $fwrite(fd, "%c", recorded[index]);
    $fclose(fd);
    fd = $fopen(fields_path, "w");
    for (int index = 0; index < recorded_fields; index++) $fdisplay(fd, "%s", expect_fields[index]);
    $fclose(fd);
    status = $system(
        $sformatf(
            "/usr/bin/python3 %s/dv/unit/nal/check_headers.py %s %s > %s/headers.log 2>&1",
            root,
            stream_path,
            fields_path,
            build
        )
    );
    if (status != 0) fail($sformatf("ffmpeg header check failed, see %s/headers.log", build));

    // what the ring saw
    $display("%0d bursts, %0d beats, %0d partial, %0d continued, %0d to 4 KB, %0d to the ring end",
             u_ring.bursts, u_ring.beats, u_ring.partial_beats, u_ring.continued_beats,
             u_ring.bursts_to_4k, u_ring.bursts_to_ring_end);
    $display("%0d ring wraps, %0d full cycles, at most %0d bursts pending, %0d reports, %0d cycles",
             u_ring.ring_wraps, u_ring.full_cycles, u_ring.most_pending, reports_seen, cycle);
    if (u_ring.bursts_to_4k == 0) fail("no burst ended at a 4 KB boundary");
    if (u_ring.bursts_to_ring_end == 0) fail("no burst ended at the ring end");
    if (u_ring.ring_wraps == 0) fail("the ring never wrapped");
    if (u_ring.partial_beats == 0) fail("no partial beat");
    if (u_ring.continued_beats == 0) fail("no frame continued in a partly written beat");
    if (u_ring.most_pending < 2) fail("never more than one burst pending");
    if (u_ring.errors != 0) fail($sformatf("%0d protocol errors at the ring", u_ring.errors));
    $display("%0d stream counts checked", caps_checked);
    if (caps_checked == 0) fail("no stream count checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
