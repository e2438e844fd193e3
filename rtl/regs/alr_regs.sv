module alr_regs
  import alr_pkg::*;
  import alr_regs_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 7680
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

    // job queue
    output job_t       [JOB_SLOTS-1:0] o_jobs,
    output logic                       o_start_valid,
    input  logic                       i_start_ready,
    output frame_tag_t                 o_start_frame,

    // control
    output logic                           o_flush,
    input  logic          [UNIT_COUNT-1:0] i_unit_idle,
    output logic          [UNIT_COUNT-1:0] o_clk_force,
    input  logic                           i_read_error,
    input  logic                           i_write_error,
    input  logic                           i_report_valid,
    input  frame_report_t                  i_report,

    // bitstream ring
    output logic [ADDR_W-1:0] o_ring_base,
    output logic [      31:0] o_ring_size,
    output logic [      31:0] o_ring_rdptr,
    output logic              o_ring_rdptr_moved,
    output logic              o_ring_restart,
    input  logic [      31:0] i_ring_wrptr
);

  localparam int unsigned PRODUCT_W = MB_X_W + MB_Y_W;
  localparam int unsigned CAP_PROD_W = SLICE_CAP_W + SLICE_MBS_W;
  localparam int unsigned RECIP_PROD_W = PRODUCT_W + SLICE_RECIP_W;
  localparam int unsigned QUOTIENT_W = RECIP_PROD_W - SLICE_RECIP_SHIFT;
  localparam int unsigned QUOT_PROD_W = QUOTIENT_W + SLICE_MBS_W;
  localparam int unsigned MB_SHIFT = 4;
  localparam logic [DIM_W:0] MB_ROUND = (DIM_W + 1)'((1 << MB_SHIFT) - 1);

  // byte cap floor
  localparam int unsigned LAG_W = $clog2(CAP_LAG + 1);
  localparam int unsigned RESERVE_BITS_W = 24;
  localparam int unsigned RESERVE_BINS_W = 21;
  localparam int unsigned FLOOR_W = 34;
  localparam int unsigned FLOOR_PROD_W = 2 * SLICE_MBS_W;

  // apb transfer
  logic                               setup;
  logic                               wait_state;
  logic          [    PUSH_WAITS-1:0] push_step_r;
  logic                               complete;
  reg_sel_e                           sel_nxt;
  reg_sel_e                           sel_r;
  logic                               write_r;
  logic                               strobe_full_r;
  logic                               value_ok_nxt;
  logic                               value_ok_r;
  logic                               pready_nxt;
  logic                               pready_r;
  logic                               stray_access;
  logic                               units_idle_r;
  logic                               refused;
  logic                               write_ok;
  logic          [    APB_DATA_W-1:0] read_data;

  // registers
  logic          [    UNIT_COUNT-1:0] clk_force_r;
  logic          [         IRQ_W-1:0] irq_status_r;
  logic          [         IRQ_W-1:0] irq_enable_r;
  logic          [         IRQ_W-1:0] irq_set;
  logic          [         IRQ_W-1:0] irq_clear;
  logic                               irq_r;
  logic          [       ERROR_W-1:0] error_r;
  logic          [       ERROR_W-1:0] error_set;
  logic          [       ERROR_W-1:0] error_clear;
  logic          [               7:0] level_idc_r;
  logic          [        ADDR_W-1:0] ring_base_r;
  logic          [              31:0] ring_size_r;
  logic          [              31:0] ring_rdptr_nxt;
  logic          [              31:0] ring_rdptr_r;
  logic                               ring_rdptr_moved_r;
  logic                               ring_restart_r;
  logic                               ring_config;

  // shadow job
  logic          [        ADDR_W-1:0] luma_addr_r;
  logic          [        ADDR_W-1:0] chroma_addr_r;
  logic          [      STRIDE_W-1:0] luma_stride_r;
  logic          [      STRIDE_W-1:0] chroma_stride_r;
  size_reg_t                          size_r;
  logic          [   SLICE_MBS_W-1:0] slice_mbs_r;
  qp_reg_t                            qp_r;
  logic          [              31:0] target_bits_r;
  logic          [              31:0] byte_cap_r;
  options_reg_t                       options_r;

  // push and pop
  logic                               job_bad;
  logic                               job_bad_r;
  logic          [           DIM_W:0] width_round;
  logic          [           DIM_W:0] height_round;
  logic          [        MB_X_W-1:0] width_mbs_r;
  logic          [        MB_Y_W-1:0] height_mbs_r;
  logic          [     PRODUCT_W-1:0] frame_mbs_r;

  // slice count check
  logic          [        MB_X_W-1:0] size_width_mbs_r;
  logic          [        MB_Y_W-1:0] size_height_mbs_r;
  logic          [     PRODUCT_W-1:0] size_mbs_r;
  slice_limit_t                       slice_limit_r;
  logic          [    QUOTIENT_W-1:0] quotient_r;
  logic          [    CAP_PROD_W-1:0] rate_slices_r;
  logic          [   QUOT_PROD_W-1:0] quotient_slices_r;
  logic                               rate_ok_r;
  logic                               slices_bad;

  // byte cap floor
  logic          [         LAG_W-1:0] floor_lag_r;
  logic          [   SLICE_MBS_W-1:0] floor_rest_r;
  logic          [RESERVE_BITS_W-1:0] floor_bits_reserve_r;
  logic          [RESERVE_BINS_W-1:0] floor_bins_reserve_r;
  logic          [       FLOOR_W-1:0] floor_bits_scaled_r;
  logic signed   [       FLOOR_W-1:0] floor_bins_excess_r;
  logic          [       FLOOR_W-1:0] floor_bound_bits_r;
  logic signed   [       FLOOR_W-1:0] floor_bound_bins_r;
  logic signed   [       FLOOR_W-1:0] floor_margin_bits_r;
  logic signed   [       FLOOR_W-1:0] floor_margin_bins_r;
  cap_slices_t                        floor_slices;
  logic                               floor_negative_r;
  logic          [    CAP_QUOT_W-1:0] floor_slices_bits_r;
  logic          [    CAP_QUOT_W-1:0] floor_slices_bins_r;
  logic          [   SLICE_MBS_W-1:0] floor_slices_r;
  logic          [  FLOOR_PROD_W-1:0] floor_product_r;
  logic                               floor_bad;
  logic                               idr_pic_id_r;
  logic                               idr_reported_r;
  logic                               push_attempt;
  logic                               push_invalid;
  logic                               push_full;
  logic                               push_commit;
  logic                               pop_attempt;
  logic                               pop_commit;
  logic                               abort_request;
  job_t                               push_job;

  // queue view
  logic          [       COUNT_W-1:0] queue_count;
  logic          [       COUNT_W-1:0] queue_active;
  logic          [       COUNT_W-1:0] queue_reports;
  logic                               queue_pending;
  logic                               head_valid;
  frame_report_t                      head;
  logic                               report_event;
  logic                               abort_done;
  logic                               flush;
  status_reg_t                        status;
  report_info_t                       report_info;
  logic                               unused;

  function automatic reg_sel_e decode(input logic [APB_ADDR_W-1:0] addr);
    case (addr)
      ADDR_ID:            return SEL_ID;
      ADDR_CTRL:          return SEL_CTRL;
      ADDR_STATUS:        return SEL_STATUS;
      ADDR_CLK_FORCE:     return SEL_CLK_FORCE;
      ADDR_IRQ_STATUS:    return SEL_IRQ_STATUS;
      ADDR_IRQ_ENABLE:    return SEL_IRQ_ENABLE;
      ADDR_ERROR:         return SEL_ERROR;
      ADDR_LEVEL_IDC:     return SEL_LEVEL_IDC;
      ADDR_RING_BASE:     return SEL_RING_BASE;
      ADDR_RING_SIZE:     return SEL_RING_SIZE;
      ADDR_RING_RDPTR:    return SEL_RING_RDPTR;
      ADDR_RING_WRPTR:    return SEL_RING_WRPTR;
      ADDR_LUMA_ADDR:     return SEL_LUMA_ADDR;
      ADDR_CHROMA_ADDR:   return SEL_CHROMA_ADDR;
      ADDR_LUMA_STRIDE:   return SEL_LUMA_STRIDE;
      ADDR_CHROMA_STRIDE: return SEL_CHROMA_STRIDE;
      ADDR_SIZE:          return SEL_SIZE;
      ADDR_SLICE_MBS:     return SEL_SLICE_MBS;
      ADDR_QP:            return SEL_QP;
      ADDR_TARGET_BITS:   return SEL_TARGET_BITS;
      ADDR_BYTE_CAP:      return SEL_BYTE_CAP;
      ADDR_OPTIONS:       return SEL_OPTIONS;
      ADDR_JOB_PUSH:      return SEL_JOB_PUSH;
      ADDR_REPORT_INFO:   return SEL_REPORT_INFO;
      ADDR_REPORT_OFFSET: return SEL_REPORT_OFFSET;
      ADDR_REPORT_BYTES:  return SEL_REPORT_BYTES;
      ADDR_REPORT_POP:    return SEL_REPORT_POP;
      default:            return SEL_NONE;
    endcase
  endfunction

  // setup phase
  // the register is decoded and the written value checked one cycle early to keep every
  // apb input off the paths to the apb outputs
  assign setup        = i_psel && !i_penable;
  assign wait_state   = i_psel && i_penable && !pready_r;
  assign sel_nxt      = decode(i_paddr);

  // An access phase whose setup phase fell before or in a reset is answered after one wait
  // state as an access to no register, because its requester cannot leave it without pready.
  assign stray_access = wait_state && (push_step_r == '0);

  always_comb begin
    unique case (sel_nxt)
      SEL_RING_BASE: value_ok_nxt = (i_pwdata[RING_ALIGN_W-1:0] == '0);
      SEL_RING_SIZE:
      value_ok_nxt = (i_pwdata[RING_ALIGN_W-1:0] == '0) && (i_pwdata >= RING_SIZE_MIN)
          && (i_pwdata <= RING_SIZE_MAX);
      SEL_RING_RDPTR: value_ok_nxt = (i_pwdata < ring_size_r);
      default: value_ok_nxt = 1'b1;
    endcase
  end

  always_comb begin
    pready_nxt = 1'b0;
    if (setup) begin
      pready_nxt = !(i_pwrite && (sel_nxt == SEL_JOB_PUSH));
    end else if (wait_state) begin
      pready_nxt = push_step_r[PUSH_WAITS-1] || stray_access;
    end
  end

  // one bit per wait state of a push, each loading one step of the checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_step_r <= '0;
    end else begin
      push_step_r <= {push_step_r[PUSH_WAITS-2:0], setup && i_pwrite && (sel_nxt == SEL_JOB_PUSH)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r      <= 1'b0;
      sel_r         <= SEL_NONE;
      write_r       <= 1'b0;
      strobe_full_r <= 1'b0;
      value_ok_r    <= 1'b0;
    end else begin
      pready_r <= pready_nxt;
      if (setup) begin
        sel_r         <= sel_nxt;
        write_r       <= i_pwrite;
        strobe_full_r <= (i_pstrb == 4'hf);
        value_ok_r    <= value_ok_nxt;
      end else if (stray_access) begin
        sel_r   <= SEL_NONE;
        write_r <= 1'b0;
      end
    end
  end

  // job checks
  always_comb begin
    job_bad = 1'b0;

    if ((size_r.width == '0) || size_r.width[0] || (32'(size_r.width) > MAX_WIDTH)) begin
      job_bad = 1'b1;
    end
    if ((size_r.height == '0) || size_r.height[0] || (32'(size_r.height) > MAX_HEIGHT)) begin
      job_bad = 1'b1;
    end

    if ((luma_addr_r[PIXEL_ALIGN_W-1:0] != '0) || (chroma_addr_r[PIXEL_ALIGN_W-1:0] != '0)) begin
      job_bad = 1'b1;
    end
    if (luma_stride_r[PIXEL_ALIGN_W-1:0] != '0) begin
      job_bad = 1'b1;
    end
    if (chroma_stride_r[PIXEL_ALIGN_W-1:0] != '0) begin
      job_bad = 1'b1;
    end

    // a chroma line of nv12 holds as many bytes as a luma line
    if (luma_stride_r < STRIDE_W'(size_r.width)) begin
      job_bad = 1'b1;
    end
    if (chroma_stride_r < STRIDE_W'(size_r.width)) begin
      job_bad = 1'b1;
    end

    if (slice_mbs_r == '0) begin
      job_bad = 1'b1;
    end

    if ((int'(options_r.chroma_qp_offset) < CHROMA_QP_OFFSET_MIN)
        || (int'(options_r.chroma_qp_offset) > CHROMA_QP_OFFSET_MAX)) begin
      job_bad = 1'b1;
    end

    if (32'(qp_r.qp) > QP_MAX) begin
      job_bad = 1'b1;
    end
    if (qp_r.rc_enable && ((32'(qp_r.qp_max) > QP_MAX) || (qp_r.qp_min > qp_r.qp_max))) begin
      job_bad = 1'b1;
    end

  end

  assign width_round  = {1'b0, size_r.width} + MB_ROUND;
  assign height_round = {1'b0, size_r.height} + MB_ROUND;

  // the frame size in macroblocks follows SIZE, so a push that directly follows a SIZE write
  // already finds it registered
  always_ff @(posedge i_clk) begin
    if (setup && i_pwrite && (sel_nxt == SEL_SIZE)) begin
      size_width_mbs_r  <= MB_X_W'(({1'b0, i_pwdata[DIM_W-1:0]} + MB_ROUND) >> MB_SHIFT);
      size_height_mbs_r <= MB_Y_W'(({1'b0, i_pwdata[16+DIM_W-1:16]} + MB_ROUND) >> MB_SHIFT);
    end
  end

  // slice count against the level, a multiply per phase: the count of slices that fit the
  // frame term in the setup phase, its product with SLICE_MBS in the wait state, and the
  // compare when the push completes
  always_ff @(posedge i_clk) begin
    if (setup && i_pwrite && (sel_nxt == SEL_JOB_PUSH)) begin
      quotient_r <= QUOTIENT_W'((RECIP_PROD_W'(size_mbs_r) * RECIP_PROD_W'(slice_limit_r.recip))
          >> SLICE_RECIP_SHIFT);
      rate_slices_r <= CAP_PROD_W'(slice_limit_r.rate_cap) * CAP_PROD_W'(slice_mbs_r);
    end
    if (push_step_r[0]) begin
      quotient_slices_r <= QUOT_PROD_W'(quotient_r) * QUOT_PROD_W'(slice_mbs_r);
      rate_ok_r         <= CAP_PROD_W'(size_mbs_r) <= rate_slices_r;
    end
  end

  assign slices_bad = slice_limit_r.limited && !rate_ok_r
      && (QUOT_PROD_W'(size_mbs_r) > quotient_slices_r);

  // push pipeline
  // checks and macroblock counts are registered in the setup phase and the product in the
  // wait state, which gives the multiplier a cycle of its own
  always_ff @(posedge i_clk) begin
    if (setup && i_pwrite && (sel_nxt == SEL_JOB_PUSH)) begin
      job_bad_r    <= job_bad;
      width_mbs_r  <= MB_X_W'(width_round >> MB_SHIFT);
      height_mbs_r <= MB_Y_W'(height_round >> MB_SHIFT);
    end
    if (push_step_r[0]) begin
      frame_mbs_r <= PRODUCT_W'(width_mbs_r) * PRODUCT_W'(height_mbs_r);
    end
  end

  // byte cap floor, max(BX, BG) with A = PS, T = 0, E = 0, Q = ceil(N / S) and the lag cut to
  // N, tested one step per wait state without dividing by S: C < floor exactly when a margin
  // is negative or N > S * floor(margin / bytes per slice)
  always_ff @(posedge i_clk) begin
    if (setup && i_pwrite && (sel_nxt == SEL_JOB_PUSH)) begin
      if (size_mbs_r < PRODUCT_W'(CAP_LAG)) begin
        floor_lag_r  <= LAG_W'(size_mbs_r);
        floor_rest_r <= '0;
      end else begin
        floor_lag_r  <= LAG_W'(CAP_LAG);
        floor_rest_r <= SLICE_MBS_W'(size_mbs_r - PRODUCT_W'(CAP_LAG));
      end
    end
    if (push_step_r[0]) begin
      floor_bits_reserve_r <= RESERVE_BITS_W'(floor_lag_r) * RESERVE_BITS_W'(MB_LIMIT_BITS)
          + RESERVE_BITS_W'(floor_rest_r) * RESERVE_BITS_W'(CAP_REDUCED_BITS)
          + RESERVE_BITS_W'(CAP_QP_BITS);
      floor_bins_reserve_r <= RESERVE_BINS_W'(floor_lag_r) * RESERVE_BINS_W'(CAP_FULL_BINS)
          + RESERVE_BINS_W'(floor_rest_r) * RESERVE_BINS_W'(CAP_REDUCED_BINS)
          + RESERVE_BINS_W'(CAP_QP_BINS);
    end
    if (push_step_r[1]) begin
      floor_bits_scaled_r <= FLOOR_W'(floor_bits_reserve_r) * FLOOR_W'(3) + FLOOR_W'(15);
      floor_bins_excess_r <= $signed(
          FLOOR_W'(floor_bins_reserve_r) * FLOOR_W'(3)
      ) - $signed(
          FLOOR_W'(size_mbs_r) * FLOOR_W'(288)
      );
    end
    if (push_step_r[2]) begin
      floor_bound_bits_r <= FLOOR_W'(CAP_PARAM_BYTES + 2) + (floor_bits_scaled_r >> 4);
      floor_bound_bins_r <= $signed(FLOOR_W'(CAP_PARAM_BYTES + 4)) + (floor_bins_excess_r >>> 5);
    end
    if (push_step_r[3]) begin
      floor_margin_bits_r <= $signed(FLOOR_W'(byte_cap_r)) - $signed(floor_bound_bits_r);
      floor_margin_bins_r <= $signed(FLOOR_W'(byte_cap_r)) - floor_bound_bins_r;
    end
    if (push_step_r[4]) begin
      floor_negative_r    <= floor_slices.negative;
      floor_slices_bits_r <= floor_slices.from_bits;
      floor_slices_bins_r <= floor_slices.from_bins;
    end
    if (push_step_r[5]) begin
      logic [CAP_QUOT_W-1:0] slices;
      slices = (floor_slices_bits_r < floor_slices_bins_r) ? floor_slices_bits_r
                                                           : floor_slices_bins_r;
      floor_slices_r <= (slices[CAP_QUOT_W-1:SLICE_MBS_W] != '0) ? '1 : SLICE_MBS_W'(slices);
    end
    if (push_step_r[6]) begin
      floor_product_r <= FLOOR_PROD_W'(floor_slices_r) * FLOOR_PROD_W'(slice_mbs_r);
    end
  end

  assign floor_slices = cap_slices(
      CAP_MARGIN_W'(floor_margin_bits_r), CAP_MARGIN_W'(floor_margin_bins_r)
  );

  assign floor_bad = (byte_cap_r != '0)
      && (floor_negative_r || (FLOOR_PROD_W'(size_mbs_r) > floor_product_r));

  always_comb begin
    push_job                  = '0;
    push_job.luma_addr        = luma_addr_r;
    push_job.chroma_addr      = chroma_addr_r;
    push_job.luma_stride      = luma_stride_r;
    push_job.chroma_stride    = chroma_stride_r;
    push_job.width            = size_r.width;
    push_job.height           = size_r.height;
    push_job.width_mbs        = width_mbs_r;
    push_job.height_mbs       = height_mbs_r;
    push_job.frame_mbs        = MB_ADDR_W'(frame_mbs_r);
    push_job.slice_mbs        = MB_ADDR_W'(slice_mbs_r);
    push_job.rc_enable        = qp_r.rc_enable;
    push_job.qp               = qp_r.qp;
    push_job.qp_min           = qp_r.qp_min;
    push_job.qp_max           = qp_r.qp_max;
    push_job.target_bits      = target_bits_r;
    push_job.byte_cap         = byte_cap_r;
    push_job.chroma_qp_offset = options_r.chroma_qp_offset;
    push_job.deblock_disable  = options_r.deblock_disable;
    push_job.aq_strength      = options_r.aq_strength;
    push_job.level_idc        = level_idc_r;
    push_job.idr_pic_id       = idr_pic_id_r;
  end

  // access phase
  assign complete     = i_psel && i_penable && pready_r;
  assign push_invalid = job_bad_r || slices_bad || floor_bad || flush;
  assign push_full    = (32'(queue_count) == JOB_SLOTS);
  assign ring_config  = (queue_count != '0) || flush;

  always_comb begin
    unique case (sel_r)
      SEL_NONE: refused = 1'b1;
      SEL_ID, SEL_STATUS, SEL_RING_WRPTR, SEL_REPORT_INFO, SEL_REPORT_OFFSET, SEL_REPORT_BYTES:
      refused = write_r;
      SEL_RING_BASE, SEL_RING_SIZE:
      refused = write_r && (!strobe_full_r || !value_ok_r || ring_config);
      SEL_RING_RDPTR: refused = write_r && (!strobe_full_r || !value_ok_r);
      SEL_JOB_PUSH: refused = write_r && (!strobe_full_r || push_invalid || push_full);
      SEL_REPORT_POP: refused = write_r && (!strobe_full_r || !head_valid);
      default: refused = write_r && !strobe_full_r;
    endcase
  end

  assign write_ok      = complete && write_r && !refused;
  assign push_attempt  = complete && write_r && strobe_full_r && (sel_r == SEL_JOB_PUSH);
  assign push_commit   = write_ok && (sel_r == SEL_JOB_PUSH);
  assign pop_attempt   = complete && write_r && strobe_full_r && (sel_r == SEL_REPORT_POP);
  assign pop_commit    = write_ok && (sel_r == SEL_REPORT_POP);
  assign abort_request = write_ok && (sel_r == SEL_CTRL) && i_pwdata[0];

  // The idle flags of the units are registered before the status read, so that no path runs
  // from the units' pipelines to o_prdata. A unit only leaves idle for a job that is already
  // pending, so the cycle of delay never shows BUSY low with work in the block.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      units_idle_r <= 1'b1;
    end else begin
      units_idle_r <= &i_unit_idle;
    end
  end

  // read data
  always_comb begin
    status             = '0;
    status.allocated   = queue_count;
    status.active      = queue_active;
    status.reports     = queue_reports;
    status.aborting    = flush;
    status.busy        = queue_pending || flush || !units_idle_r;

    report_info        = '0;
    report_info.valid  = head_valid;
    report_info.job    = head_valid ? head.job : '0;
    report_info.status = head_valid ? head.status : FRAME_COMPLETE;
  end

  always_comb begin
    unique case (sel_r)
      SEL_ID:            read_data = ID_VALUE;
      SEL_STATUS:        read_data = status;
      SEL_CLK_FORCE:     read_data = APB_DATA_W'(clk_force_r);
      SEL_IRQ_STATUS:    read_data = APB_DATA_W'(irq_status_r);
      SEL_IRQ_ENABLE:    read_data = APB_DATA_W'(irq_enable_r);
      SEL_ERROR:         read_data = APB_DATA_W'(error_r);
      SEL_LEVEL_IDC:     read_data = APB_DATA_W'(level_idc_r);
      SEL_RING_BASE:     read_data = ring_base_r;
      SEL_RING_SIZE:     read_data = ring_size_r;
      SEL_RING_RDPTR:    read_data = ring_rdptr_r;
      SEL_RING_WRPTR:    read_data = i_ring_wrptr;
      SEL_LUMA_ADDR:     read_data = luma_addr_r;
      SEL_CHROMA_ADDR:   read_data = chroma_addr_r;
      SEL_LUMA_STRIDE:   read_data = APB_DATA_W'(luma_stride_r);
      SEL_CHROMA_STRIDE: read_data = APB_DATA_W'(chroma_stride_r);
      SEL_SIZE:          read_data = size_r;
      SEL_SLICE_MBS:     read_data = APB_DATA_W'(slice_mbs_r);
      SEL_QP:            read_data = qp_r;
      SEL_TARGET_BITS:   read_data = target_bits_r;
      SEL_BYTE_CAP:      read_data = byte_cap_r;
      SEL_OPTIONS:       read_data = options_r;
      SEL_REPORT_INFO:   read_data = report_info;
      SEL_REPORT_OFFSET: read_data = head_valid ? head.start_offset : '0;
      SEL_REPORT_BYTES:  read_data = head_valid ? head.bytes : '0;
      default:           read_data = '0;
    endcase
  end

  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = o_pready && refused;
  assign o_prdata  = (o_pready && !write_r) ? read_data : '0;

  // read pointer, cleared with the ring
  always_comb begin
    ring_rdptr_nxt = ring_rdptr_r;
    if (write_ok) begin
      unique case (sel_r)
        SEL_RING_BASE, SEL_RING_SIZE: ring_rdptr_nxt = '0;
        SEL_RING_RDPTR:               ring_rdptr_nxt = i_pwdata;
        default:                      ;
      endcase
    end
  end

  // register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clk_force_r        <= '0;
      irq_enable_r       <= '0;
      level_idc_r        <= LEVEL_IDC_RESET;
      ring_base_r        <= '0;
      ring_size_r        <= RING_SIZE_RESET;
      ring_rdptr_r       <= '0;
      ring_rdptr_moved_r <= 1'b0;
      ring_restart_r     <= 1'b0;
      luma_addr_r        <= '0;
      chroma_addr_r      <= '0;
      luma_stride_r      <= '0;
      chroma_stride_r    <= '0;
      size_r             <= '0;
      size_mbs_r         <= '0;
      slice_limit_r      <= slice_limit(LEVEL_IDC_RESET);
      slice_mbs_r        <= '0;
      qp_r               <= '{qp: QP_RESET, qp_max: QP_MAX_RESET, default: '0};
      target_bits_r      <= '0;
      byte_cap_r         <= '0;
      options_r          <= '0;
      idr_pic_id_r       <= 1'b0;
      idr_reported_r     <= 1'b1;
    end else begin
      ring_restart_r     <= write_ok && ((sel_r == SEL_RING_BASE) || (sel_r == SEL_RING_SIZE));

      // The writer wakes on this pulse rather than on a compare of its own, so that its clock
      // enable does not hang on the 32-bit pointer. A write of the value held gives no pulse.
      ring_rdptr_r       <= ring_rdptr_nxt;
      ring_rdptr_moved_r <= ring_rdptr_nxt != ring_rdptr_r;

      // after an abort the next job takes the opposite of the last frame reported whole, and
      // idr_reported_r resets to 1 so that this is 0 when no frame was
      if (i_report_valid && !flush) begin
        idr_reported_r <= o_jobs[i_report.job].idr_pic_id;
      end
      if (push_commit) begin
        idr_pic_id_r <= !idr_pic_id_r;
      end else if (abort_done) begin
        idr_pic_id_r <= !idr_reported_r;
      end

      if (write_ok) begin
        unique case (sel_r)
          SEL_CLK_FORCE:     clk_force_r <= i_pwdata[UNIT_COUNT-1:0];
          SEL_IRQ_ENABLE:    irq_enable_r <= i_pwdata[IRQ_W-1:0];
          SEL_LEVEL_IDC: begin
            level_idc_r   <= i_pwdata[7:0];
            slice_limit_r <= slice_limit(i_pwdata[7:0]);
          end
          SEL_RING_BASE:     ring_base_r <= i_pwdata;
          SEL_RING_SIZE:     ring_size_r <= i_pwdata;
          SEL_LUMA_ADDR:     luma_addr_r <= i_pwdata;
          SEL_CHROMA_ADDR:   chroma_addr_r <= i_pwdata;
          SEL_LUMA_STRIDE:   luma_stride_r <= i_pwdata[STRIDE_W-1:0];
          SEL_CHROMA_STRIDE: chroma_stride_r <= i_pwdata[STRIDE_W-1:0];
          SEL_SIZE: begin
            size_r.width  <= i_pwdata[DIM_W-1:0];
            size_r.height <= i_pwdata[16+:DIM_W];
            size_mbs_r    <= PRODUCT_W'(size_width_mbs_r) * PRODUCT_W'(size_height_mbs_r);
          end
          SEL_SLICE_MBS:     slice_mbs_r <= i_pwdata[SLICE_MBS_W-1:0];
          SEL_QP: begin
            qp_r.qp        <= i_pwdata[QP_W-1:0];
            qp_r.qp_min    <= i_pwdata[8+:QP_W];
            qp_r.qp_max    <= i_pwdata[16+:QP_W];
            qp_r.rc_enable <= i_pwdata[24];
          end
          SEL_TARGET_BITS:   target_bits_r <= i_pwdata;
          SEL_BYTE_CAP:      byte_cap_r <= i_pwdata;
          SEL_OPTIONS: begin
            options_r.deblock_disable  <= i_pwdata[0];
            options_r.chroma_qp_offset <= i_pwdata[8+:5];
            options_r.aq_strength      <= i_pwdata[16+:3];
          end
          default:           ;
        endcase
      end
    end
  end

  // sticky status
  // a hardware set wins over a clear in the same cycle to avoid losing an event
  always_comb begin
    error_set = '0;
    error_set[ERROR_PUSH_INVALID] = push_attempt && push_invalid;
    error_set[ERROR_PUSH_FULL] = push_attempt && push_full;
    error_set[ERROR_READ_BUS] = i_read_error;
    error_set[ERROR_WRITE_BUS] = i_write_error;
    error_set[ERROR_POP_EMPTY] = pop_attempt && !head_valid;

    irq_set = '0;
    irq_set[IRQ_FRAME_DONE] = report_event;
    irq_set[IRQ_ERROR] = |error_set;
    irq_set[IRQ_ABORT_DONE] = abort_done;

    error_clear = (write_ok && (sel_r == SEL_ERROR)) ? i_pwdata[ERROR_W-1:0] : '0;
    irq_clear = (write_ok && (sel_r == SEL_IRQ_STATUS)) ? i_pwdata[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r      <= '0;
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      error_r      <= (error_r & ~error_clear) | error_set;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  // job queue and abort
  alr_regs_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (push_commit),
      .i_push_job    (push_job),
      .i_pop         (pop_commit),
      .i_abort       (abort_request),
      .o_count       (queue_count),
      .o_active      (queue_active),
      .o_reports     (queue_reports),
      .o_pending     (queue_pending),
      .o_head_valid  (head_valid),
      .o_head        (head),
      .o_report_event(report_event),
      .o_abort_done  (abort_done),
      .o_jobs        (o_jobs),
      .o_start_valid (o_start_valid),
      .i_start_ready (i_start_ready),
      .o_start_frame (o_start_frame),
      .o_flush       (flush),
      .i_unit_idle   (i_unit_idle),
      .i_read_error  (i_read_error),
      .i_write_error (i_write_error),
      .i_report_valid(i_report_valid),
      .i_report      (i_report),
      .i_ring_wrptr  (i_ring_wrptr)
  );

  assign o_flush            = flush;
  assign o_irq              = irq_r;
  assign o_clk_force        = clk_force_r;
  assign o_ring_base        = ring_base_r;
  assign o_ring_size        = ring_size_r;
  assign o_ring_rdptr       = ring_rdptr_r;
  assign o_ring_rdptr_moved = ring_rdptr_moved_r;
  assign o_ring_restart     = ring_restart_r;

  // pprot is accepted and ignored
  assign unused             = ^{i_pprot, frame_mbs_r, slice_mbs_r};

`ifndef SYNTHESIS
  initial begin
    if ((MAX_WIDTH < 1920) || (MAX_WIDTH > MAX_WIDTH_LIMIT) || (MAX_WIDTH % 16 != 0)) begin
      $fatal(1, "MAX_WIDTH %0d outside 1920 to %0d in steps of 16", MAX_WIDTH, MAX_WIDTH_LIMIT);
    end
  end

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("pready high in reset");

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable)
  else $error("pready outside an access phase");

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready)
  else $error("pslverr without pready");

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable && $stable(
      {i_paddr, i_pwrite, i_pwdata, i_pstrb}
  ))
  else $error("setup phase not followed by a stable access phase");

  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready
    |=> i_psel && i_penable && $stable(
      {i_paddr, i_pwrite, i_pwdata, i_pstrb}
  ))
  else $error("access phase changed before pready");

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable && !$past(
      i_psel && i_penable && !o_pready
  ) |-> $past(
      setup
  ))
  else $error("access phase without a setup phase");

  a_zero_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && !(i_pwrite && (sel_nxt == SEL_JOB_PUSH)) |=> o_pready)
  else $error("wait state on a transfer other than a push");

  a_push_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && i_pwrite && (sel_nxt == SEL_JOB_PUSH) |=> !o_pready [* PUSH_WAITS] ##1 o_pready)
  else $error("push not answered after %0d wait states", PUSH_WAITS);

  a_push_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(push_step_r))
  else $error("push wait state out of step");

  a_stray_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stray_access |=> o_pready && o_pslverr && (o_prdata == '0) && !write_r && (sel_r == SEL_NONE))
  else $error("access phase without a setup seen was not refused");

  a_push_wait_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_step_r[PUSH_WAITS-1] |=> o_pready)
  else $error("push held more than %0d wait states", PUSH_WAITS);

  a_irq_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ))
  else $error("interrupt output out of step with its status");

  a_restart_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ring_restart |-> !flush && (queue_count == '0) && (ring_rdptr_r == '0))
  else $error("ring restart with jobs allocated or an abort in progress");

  a_rdptr_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_rdptr_r < ring_size_r)
  else $error("ring read pointer %0d beyond ring size %0d", ring_rdptr_r, ring_size_r);

  a_rdptr_moved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ##1 o_ring_rdptr_moved == (o_ring_rdptr != $past(
      o_ring_rdptr
  )))
  else $error("read pointer move pulse out of step with the pointer");

  a_push_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_commit |-> !job_bad_r && !slices_bad && !floor_bad && !flush)
  else $error("invalid job queued");
`endif

endmodule
