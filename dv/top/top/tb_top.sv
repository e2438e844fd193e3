module tb_top;
  import alr_pkg::*;
  import alr_apb_driver_pkg::*;
  import alr_idr_rule_pkg::*;
  import tb_top_pkg::*;

  parameter int unsigned MAX_WIDTH = 7680;
  parameter int unsigned READ_OUTSTANDING = 8;

  // register map
  localparam int PUSH_WAIT_STATES = 7;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CLK_FORCE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LEVEL_IDC = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RING_RDPTR = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WRPTR = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_LUMA_ADDR = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_PUSH = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_REPORT_INFO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REPORT_OFFSET = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_REPORT_BYTES = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_REPORT_POP = 12'h08C;
  localparam int unsigned SHADOW_REGS = 10;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h414C_5201;
  localparam logic [APB_DATA_W-1:0] QP_RESET = 32'h0033_001A;

  localparam logic [31:0] IRQ_FRAME_DONE = 32'h1;
  localparam logic [31:0] IRQ_ERROR = 32'h2;
  localparam logic [31:0] IRQ_ABORT_DONE = 32'h4;
  localparam logic [31:0] ERROR_PUSH_INVALID = 32'h01;
  localparam logic [31:0] ERROR_PUSH_FULL = 32'h02;
  localparam logic [31:0] ERROR_READ_BUS = 32'h04;
  localparam logic [31:0] ERROR_WRITE_BUS = 32'h08;
  localparam int unsigned STATUS_BUSY_BIT = 13;
  localparam int unsigned STATUS_ABORTING_BIT = 12;

  // limits and targets
  localparam int unsigned QUIET_CYCLES = 10_000;
  localparam int unsigned STALL_LIMIT = 400_000;
  localparam int unsigned IRQ_LIMIT = 2_000_000;
  localparam int unsigned OTHER_PENABLE_PCT = 50;
  localparam real LOOP_AVERAGE_TARGET = 64.0;
  localparam real LOOP_MAX_TARGET = 96.0;
  localparam real BINS_PER_CYCLE_TARGET = 3.0;
  localparam real DUTY_TARGET = 0.70;
  localparam real ENABLED_PER_MB_TARGET = 44.0;
  localparam int unsigned DUTY_QP = 37;
  localparam int unsigned BINS_QP = 22;
  localparam int unsigned PIPELINE_RATE = 64;
  localparam int unsigned READ_BOUND_WIDTH = 256;
  localparam int unsigned DEPENDENCY_BOUND_WIDTH = 32;
  localparam string DUTY_NAME[DUTY_UNITS] = '{"cd", "fd", "rec", "cabac"};
  localparam string GATE_NAME[UNIT_COUNT] = '{
      "fetch",
      "cd",
      "rc",
      "fd",
      "rec",
      "chroma",
      "nbr",
      "se",
      "cabac",
      "nal"
  };

  typedef logic [ADDR_W-1:0] addr_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   reset_request = 1'b1;
  always #1 clk = ~clk;

  // host state
  alr_apb_driver                     apb;
  string                             build_dir;
  string                             case_dir;
  string                             case_name;
  bit                                enforce_targets;
  int unsigned                       targets_missed;
  longint unsigned                   cycle;
  longint unsigned                   max_cycles;
  int unsigned                       failures;
  bit                                unmodelled_jobs = 1'b0;

  host_job_t                         jobs                      [          $];
  host_job_t                         alternates                [int];
  int unsigned                       pending                   [          $];
  queued_t                           queued                    [          $];
  report_t                           to_verify                 [          $];
  result_t                           results                   [          $];
  result_t                           case_results              [          $];
  logic            [            7:0] stream                    [          $];
  logic            [           31:0] shadow                    [SHADOW_REGS];
  int unsigned                       next_slot;
  addr_t                             ring_base;
  longint unsigned                   ring_size;
  logic            [           31:0] host_wrptr;
  logic            [           31:0] reader_rdptr;
  longint unsigned                   rdptr;
  longint unsigned                   frame_start;
  bit                                aborting;
  bit                                abort_by_host;
  bit                                abort_read_error;
  bit                                abort_write_error;
  int unsigned                       abort_status_seen;
  bit                                read_error_armed;
  bit                                write_error_armed;
  bit                                read_error_reported;
  bit                                write_error_reported;
  longint unsigned                   last_progress;

  // reset requests
  int unsigned                       reset_mode;
  longint unsigned                   reset_arg;
  longint unsigned                   reset_armed_at;
  bit                                reset_armed;
  bit                                reset_hit;
  bit                                first_access_exact = 1'b0;
  longint unsigned                   loop_base;

  // dut ports
  logic                              irq;
  logic                              arvalid;
  logic                              arready;
  logic            [   AXI_ID_W-1:0] arid;
  addr_t                             araddr;
  logic            [  AXI_LEN_W-1:0] arlen;
  logic            [            2:0] arsize;
  logic            [            1:0] arburst;
  logic            [            3:0] arcache;
  logic            [            2:0] arprot;
  logic                              rvalid;
  logic                              rready;
  logic            [   AXI_ID_W-1:0] rid;
  logic            [  RD_DATA_W-1:0] rdata;
  logic            [            1:0] rresp;
  logic                              rlast;
  logic                              awvalid;
  logic                              awready;
  logic            [   AXI_ID_W-1:0] awid;
  addr_t                             awaddr;
  logic            [  AXI_LEN_W-1:0] awlen;
  logic            [            2:0] awsize;
  logic            [            1:0] awburst;
  logic            [            3:0] awcache;
  logic            [            2:0] awprot;
  logic                              wvalid;
  logic                              wready;
  logic            [  WR_DATA_W-1:0] wdata;
  logic            [WR_DATA_W/8-1:0] wstrb;
  logic                              wlast;
  logic                              bvalid;
  logic                              bready;
  logic            [   AXI_ID_W-1:0] bid;
  logic            [            1:0] bresp;

  alr_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  alr_top #(
      .MAX_WIDTH       (MAX_WIDTH),
      .READ_OUTSTANDING(READ_OUTSTANDING)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (apb_if.psel),
      .i_penable(apb_if.penable),
      .i_pwrite (apb_if.pwrite),
      .i_paddr  (apb_if.paddr),
      .i_pwdata (apb_if.pwdata),
      .i_pstrb  (apb_if.pstrb),
      .i_pprot  (apb_if.pprot),
      .o_prdata (apb_if.prdata),
      .o_pready (apb_if.pready),
      .o_pslverr(apb_if.pslverr),
      .o_irq    (irq),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .o_arcache(arcache),
      .o_arprot (arprot),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_awcache(awcache),
      .o_awprot (awprot),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bid    (bid),
      .i_bresp  (bresp)
  );

  // memories left out of a reset of the block alone
  bit   models_hold = 1'b0;
  logic models_rst_n;
  assign models_rst_n = rst_n || models_hold;

  // channel gates between the memories and the block
  logic source_arvalid;
  logic source_arready;
  logic source_rvalid;
  logic source_rready;
  logic ring_awvalid;
  logic ring_awready;
  logic ring_bvalid;
  logic ring_bready;
  bit   read_address_open = 1'b1;
  bit   read_open = 1'b1;
  bit   address_open;
  bit   response_open;
  bit   response_trial_open = 1'b1;
  bit   response_hold_open = 1'b1;
  assign source_arvalid = arvalid && read_address_open;
  assign arready        = source_arready && read_address_open;
  assign rvalid         = source_rvalid && read_open;
  assign source_rready  = rready && read_open;
  assign ring_awvalid   = awvalid && address_open;
  assign awready        = ring_awready && address_open;
  assign response_open  = response_trial_open && response_hold_open;
  assign bvalid         = ring_bvalid && response_open;
  assign ring_bready    = bready && response_open;

  alr_axi_rd_mem u_source (
      .i_clk    (clk),
      .i_rst_n  (models_rst_n),
      .i_arvalid(source_arvalid),
      .o_arready(source_arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .o_rvalid (source_rvalid),
      .i_rready (source_rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  alr_axi_wr_ring u_ring (
      .i_clk        (clk),
      .i_rst_n      (models_rst_n),
      .i_ring_base  (ring_base),
      .i_ring_size  (32'(ring_size)),
      .i_wrptr      (host_wrptr),
      .o_rdptr      (reader_rdptr),
      .o_rdptr_write(),
      .i_awvalid    (ring_awvalid),
      .o_awready    (ring_awready),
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
      .o_bvalid     (ring_bvalid),
      .i_bready     (ring_bready),
      .o_bid        (bid),
      .o_bresp      (bresp)
  );

  // register port outputs and read attributes over the whole run
  localparam int unsigned PORT_WATCHES = 7;
  localparam string PORT_WATCH_NAME[PORT_WATCHES] = '{
      "o_prdata nonzero outside a completing read",
      "o_pslverr high with o_pready low",
      "o_irq high in the first cycle of a reset",
      "o_irq high in a later cycle of a reset",
      "o_pready, o_pslverr or o_prdata nonzero in reset",
      "read address with ARID, ARCACHE or ARPROT off its constant",
      "AXI valid or ready high in reset"
  };
  longint unsigned port_watch           [PORT_WATCHES];
  longint unsigned first_cycle_setups;
  bit              ports_checked = 1'b0;
  logic            rst_n_r = 1'b0;

  always @(posedge clk) begin
    rst_n_r <= rst_n;
    if (!rst_n) begin
      port_watch[2] += longint'(irq && rst_n_r);
      port_watch[3] += longint'(irq && !rst_n_r);
      port_watch[4] += longint'(apb_if.pready || apb_if.pslverr || apb_if.prdata != '0);
      port_watch[6] += longint'(arvalid || rready || awvalid || wvalid || bready);
    end else begin
      port_watch[0] += longint'(apb_if.prdata != '0
                                && !(apb_if.psel && apb_if.penable && apb_if.pready && !apb_if.pwrite));
      port_watch[1] += longint'(apb_if.pslverr && !apb_if.pready);
      port_watch[5] += longint'(arvalid && (arid != '0 || arcache != 4'b0011 || arprot != 3'b000));
      first_cycle_setups += longint'(!rst_n_r && apb_if.psel && !apb_if.penable);
    end
  end

  final begin
    for (int w = 0; w < PORT_WATCHES; w++) begin
      $display("port watch: %s in %0d cycles", PORT_WATCH_NAME[w], port_watch[w]);
    end
    $display("port watch: %0d transfers set up in the first cycle after a reset",
             first_cycle_setups);
  end

  // write bursts in flight and the last data beat, seen from the bus
  longint unsigned write_outstanding;
  longint unsigned last_beat_cycle;
  always @(posedge clk) begin
    if (!rst_n) begin
      write_outstanding <= 0;
    end else begin
      write_outstanding <= write_outstanding + longint'(awvalid && awready)
          - longint'(bvalid && bready);
      if (wvalid && wready) begin
        last_beat_cycle <= cycle;
      end
    end
  end

  // write bursts against the limit, write data against its address
  localparam int unsigned WRITE_LIMIT = 4;
  localparam int unsigned ADDRESS_WAIT_LIMIT = 1000;
  localparam int unsigned HOLD_OPEN_MAX = 64;

  tb_top_write_watch #(
      .LIMIT(WRITE_LIMIT)
  ) u_write_watch (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .i_awready(awready),
      .i_wvalid (wvalid),
      .i_wready (wready),
      .i_wlast  (wlast),
      .i_bvalid (bvalid),
      .i_bready (bready)
  );

  // with +aw_after_w the ring takes an address only once the block presents its first beat
  bit              address_after_data = 1'b0;
  bit              address_release = 1'b0;
  int unsigned     address_wait = 0;
  longint unsigned addresses_after_data = 0;
  longint unsigned addresses_forced = 0;
  assign address_open = !address_after_data || address_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      address_release <= 1'b0;
      address_wait = 0;
    end else if (address_after_data) begin
      if (address_release) begin
        if (ring_awvalid && ring_awready) address_release <= 1'b0;
      end else if (awvalid && u_write_watch.data_bursts == u_write_watch.addresses) begin
        if (wvalid) begin
          address_release <= 1'b1;
          addresses_after_data++;
          address_wait = 0;
        end else if (++address_wait > ADDRESS_WAIT_LIMIT) begin
          address_release <= 1'b1;
          addresses_forced++;
          address_wait = 0;
          $display("write order: burst %0d offered at cycle %0d, no data after %0d cycles",
                   u_write_watch.addresses, cycle, ADDRESS_WAIT_LIMIT);
        end
      end else begin
        address_wait = 0;
      end
    end
  end

  // with +b_hold=MIN:MAX the ring holds every response back for MIN to MAX cycles at a time
  bit              response_hold = 1'b0;
  int unsigned     hold_min;
  int unsigned     hold_max;
  int unsigned     hold_left = 0;
  longint unsigned hold_stretches = 0;
  longint unsigned held_cycles = 0;

  always @(posedge clk) begin
    if (response_hold) begin
      held_cycles += longint'(ring_bvalid && !response_hold_open);
      if (hold_left != 0) begin
        hold_left--;
      end else if (response_hold_open) begin
        if (!(bvalid && !bready)) begin
          response_hold_open <= 1'b0;
          hold_left = $urandom_range(hold_max, hold_min);
          hold_stretches++;
        end
      end else begin
        response_hold_open <= 1'b1;
        hold_left = $urandom_range(HOLD_OPEN_MAX, 1);
      end
    end
  end

  // end of the newest burst whose response has been taken, the bound of RING_WRPTR
  addr_t           burst_ends            [$];
  addr_t           responded_end;
  longint unsigned responded_count = 0;
  longint unsigned restart_responses = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_ends.delete();
      responded_count <= 0;
    end else begin
      if (awvalid && awready) begin
        burst_ends.push_back(awaddr + addr_t'((int'(awlen) + 1) * (WR_DATA_W / 8)));
      end
      if (bvalid && bready && burst_ends.size() != 0) begin
        responded_end   <= burst_ends.pop_front();
        responded_count <= responded_count + 1;
      end
    end
  end

  function automatic void check_write_watch();
    string saved;
    saved     = case_name;
    case_name = "write watch";
    $display("write watch: at most %0d bursts outstanding, %0d cycles at the limit of %0d",
             u_write_watch.most_outstanding, u_write_watch.limit_cycles, WRITE_LIMIT);
    $display("write watch: a burst with its data sent waited up to %0d cycles for its response",
             u_write_watch.longest_wait);
    if (u_write_watch.limit_faults != 0) begin
      fail($sformatf(
           "AWVALID with %0d bursts outstanding in %0d cycles",
           WRITE_LIMIT,
           u_write_watch.limit_faults
           ));
    end
    if (u_write_watch.early_data != 0) begin
      fail($sformatf("write data before its address in %0d cycles", u_write_watch.early_data));
    end
    if (u_write_watch.bready_low != 0) begin
      fail($sformatf("o_bready low outside reset in %0d cycles", u_write_watch.bready_low));
    end
    if (response_hold) begin
      $display("write watch: %0d response hold-offs of %0d to %0d cycles, %0d cycles held",
               hold_stretches, hold_min, hold_max, held_cycles);
      if (u_write_watch.limit_cycles == 0) begin
        fail("responses held off, but the limit of outstanding bursts was never reached");
      end
    end
    if (address_after_data) begin
      $display("write order: %0d addresses taken after their first beat, %0d taken without one",
               addresses_after_data, addresses_forced);
      if (addresses_forced != 0) begin
        fail($sformatf(
             "%0d addresses held back got no data: WVALID waits for AWREADY", addresses_forced));
      end
      if (addresses_after_data == 0) begin
        fail("no address was held back for its data");
      end
    end
    case_name = saved;
  endfunction

  // outputs of every unit, which must hold still once the queue has drained
  wire [1023:0] unit_outputs = 1024'({
    u_dut.unit_idle,
    u_dut.unit_busy,
    u_dut.start_ready,
    u_dut.read_error,
    u_dut.write_error,
    u_dut.report_valid,
    u_dut.ring_wrptr,
    u_dut.row_valid,
    u_dut.cd_rb_ready,
    u_dut.cd_rb_data_valid,
    u_dut.fd_rb_ready,
    u_dut.fd_rb_data_valid,
    u_dut.chroma_rb_ready,
    u_dut.chroma_rb_data_valid,
    u_dut.cd_row_release,
    u_dut.fd_row_release,
    u_dut.chroma_row_release,
    u_dut.row_ready,
    u_dut.cd_nbr_valid,
    u_dut.cd_nbr_ready,
    u_dut.cd_nbr_data_valid,
    u_dut.fd_nbr_valid,
    u_dut.fd_nbr_ready,
    u_dut.fd_nbr_data_valid,
    u_dut.rec_nbr_wr_valid,
    u_dut.rec_nbr_wr_ready,
    u_dut.chroma_nbr_valid,
    u_dut.chroma_nbr_ready,
    u_dut.chroma_nbr_data_valid,
    u_dut.chroma_nbr_wr_valid,
    u_dut.chroma_nbr_wr_ready,
    u_dut.cd_valid,
    u_dut.cd_ready,
    u_dut.fd_mb_valid,
    u_dut.fd_mb_ready,
    u_dut.chroma_mb_valid,
    u_dut.chroma_mb_ready,
    u_dut.mb_bits_valid,
    u_dut.blk_valid,
    u_dut.blk_ready,
    u_dut.rec_done_valid,
    u_dut.coef_luma_free,
    u_dut.coef_chroma_free,
    u_dut.luma_coef_wr_valid,
    u_dut.luma_info_valid,
    u_dut.chroma_coef_wr_valid,
    u_dut.chroma_info_valid,
    u_dut.reg_valid,
    u_dut.reg_ready,
    u_dut.byp_valid,
    u_dut.byp_ready,
    u_dut.out_valid,
    u_dut.out_ready,
    arvalid,
    araddr,
    rready,
    awvalid,
    awaddr,
    wvalid,
    wdata,
    wstrb,
    bready
  });

  logic [UNIT_COUNT-1:0] gate_enable;
  assign gate_enable = u_dut.unit_busy | u_dut.clk_force | {UNIT_COUNT{u_dut.flush}};

  tb_top_meter #(
      .OUTPUTS_W(1024)
  ) u_meter (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush         (u_dut.flush),
      .i_start_valid   (u_dut.start_valid),
      .i_start_ready   (u_dut.start_ready),
      .i_start_frame   (u_dut.start_frame),
      .i_fd_mb_valid   (u_dut.fd_mb_valid),
      .i_fd_mb_ready   (u_dut.fd_mb_ready),
      .i_info_valid    (u_dut.luma_info_valid),
      .i_info_slot     (u_dut.luma_info_slot),
      .i_info          (u_dut.luma_info),
      .i_coef_luma_free(u_dut.coef_luma_free),
      .i_reg_valid     (u_dut.reg_valid),
      .i_reg_ready     (u_dut.reg_ready),
      .i_reg_count     (u_dut.reg_count),
      .i_reg_entries   (u_dut.reg_entries),
      .i_byp_valid     (u_dut.byp_valid),
      .i_byp_ready     (u_dut.byp_ready),
      .i_byp_count     (u_dut.byp_count),
      .i_out_valid     (u_dut.out_valid),
      .i_out_ready     (u_dut.out_ready),
      .i_report_valid  (u_dut.report_valid),
      .i_report        (u_dut.report),
      .i_gate_enable   (gate_enable),
      .i_unit_busy     (u_dut.unit_busy),
      .i_gated_clk     (u_dut.gated_clk),
      .i_unit_outputs  (unit_outputs)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles in case %s", cycle, case_name);
    end
  end

  function automatic void fail(string text);
    failures++;
    $error("%s: %s", case_name, text);
  endfunction

  // macroblock bits to rate control against the model, in coding order, once each. Before
  // the report of a job coded with both idr_pic_id values decides, either model's bits pass,
  // and the bits of a complete frame are checked again once it has.
  int unsigned slot_job      [JOB_SLOTS];
  int unsigned model_mb_bits [int]       [int];
  int unsigned model_mb_pcm  [int];
  int unsigned other_mb_bits [int]       [int];
  int unsigned seen_mb_bits  [int]       [int];
  int unsigned next_mb_addr  [int];
  bit          mb_bits_failed[int];

  function automatic void load_mb_bits(int unsigned index, bit other = 1'b0);
    int    fd;
    int    address;
    int    bits;
    int    pcm;
    string line;
    fd = $fopen(other ? other_file(index, "_bits.txt") : model_file(index, "_bits.txt"), "r");
    if (fd == 0) begin
      $fatal(1, "no macroblock bits for job %0d", index);
    end
    if (other) begin
      other_mb_bits.delete(index);
    end else begin
      model_mb_bits.delete(index);
      model_mb_pcm[index] = 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%d %d %d", address, bits, pcm) != 3) begin
        $fatal(1, "bad macroblock bits line of job %0d: %s", index, line);
      end
      if (other) begin
        other_mb_bits[index][address] = bits;
      end else begin
        model_mb_bits[index][address] = bits;
        model_mb_pcm[index] += pcm;
      end
    end
    $fclose(fd);
    if ((other ? other_mb_bits[index].size() : model_mb_bits[index].size()) != jobs[index].mbs)
    begin
      $fatal(1, "job %0d: bits of %0d macroblocks from the model, %0d in the frame", index,
             other ? other_mb_bits[index].size() : model_mb_bits[index].size(), jobs[index].mbs);
    end
  endfunction

  // only the first fault of a job is reported, because the ones after it tend to follow from it
  function automatic void mb_bits_fault(int unsigned index, string text);
    if (!mb_bits_failed.exists(index)) begin
      fail($sformatf("%s: %s", jobs[index].name, text));
    end
    mb_bits_failed[index] = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.mb_bits_valid && !unmodelled_jobs) begin
      int unsigned index;
      int unsigned address;
      int unsigned bits;
      int unsigned expected;
      string       text;
      index   = slot_job[u_dut.mb_bits.job];
      address = int'(u_dut.mb_bits.mb_addr);
      bits    = int'(u_dut.mb_bits.bits);
      if (!model_mb_bits.exists(index) || !model_mb_bits[index].exists(address)) begin
        fail($sformatf(
             "bits of macroblock %0d in slot %0d, which the model did not code",
             address,
             u_dut.mb_bits.job
             ));
      end else begin
        expected = model_mb_bits[index][address];
        if (seen_mb_bits.exists(index) && seen_mb_bits[index].exists(address)) begin
          mb_bits_fault(index, $sformatf("bits of macroblock %0d reported twice", address));
        end else if (address != next_mb_addr[index]) begin
          text = $sformatf("bits of macroblock %0d where %0d comes next", address,
                           next_mb_addr[index]);
          mb_bits_fault(index, text);
        end
        if (bits != expected && !(other_mb_bits.exists(
                index
            ) && other_mb_bits[index][address] == bits)) begin
          text = $sformatf("macroblock %0d has %0d bits, model %0d", address, bits, expected);
          mb_bits_fault(index, text);
        end
        if (bits > MB_LIMIT_BITS) begin
          text = $sformatf("macroblock %0d has %0d bits, above %0d", address, bits, MB_LIMIT_BITS);
          mb_bits_fault(index, text);
        end
        seen_mb_bits[index][address] = bits;
        next_mb_addr[index]          = address + 1;
      end
    end
  end

  // a complete frame has reported the bits of every macroblock before its bytes were read
  function automatic void check_mb_bits(int unsigned index);
    int unsigned largest;
    int unsigned seen;
    seen = seen_mb_bits.exists(index) ? seen_mb_bits[index].size() : 0;
    if (seen != jobs[index].mbs) begin
      mb_bits_fault(index, $sformatf(
                    "bits of %0d of %0d macroblocks reported", seen, jobs[index].mbs));
      return;
    end
    largest = 0;
    foreach (seen_mb_bits[index][address]) begin
      if (seen_mb_bits[index][address] != model_mb_bits[index][address]) begin
        mb_bits_fault(index, $sformatf(
                      "macroblock %0d has %0d bits, model %0d",
                      address,
                      seen_mb_bits[index][address],
                      model_mb_bits[index][address]
                      ));
      end
      if (seen_mb_bits[index][address] > largest) begin
        largest = seen_mb_bits[index][address];
      end
    end
    $display("%s: %s largest macroblock %0d bits, %0d of %0d converted to I_PCM in the model",
             case_name, jobs[index].name, largest, model_mb_pcm[index], jobs[index].mbs);
  endfunction

  // bins of a withdrawn coding are on the channels but not in the model's count
  function automatic void check_channel_bins(int unsigned index, frame_stat_t stat);
    longint unsigned kept;
    kept = stat.bin_count - stat.withdrawn_bins;
    if (kept != jobs[index].bin_count) begin
      fail($sformatf(
           "%s: %0d bins on the coder channels, %0d of them withdrawn, model %0d",
           jobs[index].name,
           stat.bin_count,
           stat.withdrawn_bins,
           jobs[index].bin_count
           ));
    end
    if (stat.pcm_macroblocks != model_mb_pcm[index]) begin
      fail($sformatf(
           "%s: %0d macroblocks sent as I_PCM, model %0d",
           jobs[index].name,
           stat.pcm_macroblocks,
           model_mb_pcm[index]
           ));
    end
    if (stat.pcm_entries != longint'(PCM_BYTES) * stat.pcm_macroblocks) begin
      fail($sformatf(
           "%s: %0d I_PCM samples for %0d macroblocks",
           jobs[index].name,
           stat.pcm_entries,
           stat.pcm_macroblocks
           ));
    end
  endfunction

  function automatic void clear_mb_bits();
    model_mb_bits.delete();
    model_mb_pcm.delete();
    other_mb_bits.delete();
    seen_mb_bits.delete();
    next_mb_addr.delete();
    mb_bits_failed.delete();
  endfunction

  // abort causes seen on the bus since the last accepted push, and the idr_pic_id of each
  // report, decided from the statuses read before it
  alr_idr_rule idr_rule;
  bit          abort_since_push;

  always @(posedge clk) begin
    if (rst_n && ((rvalid && rready && rresp[1]) || (bvalid && bready && bresp[1])
        || (apb_if.psel && apb_if.penable && apb_if.pready && !apb_if.pslverr && apb_if.pwrite
        && apb_if.paddr == REG_CTRL && apb_if.pwdata[0]))) begin
      abort_since_push = 1'b1;
    end
  end

  // the fields of the model's run with the other idr_pic_id
  function automatic void swap_runs(int unsigned index);
    host_job_t other;
    other                       = alternates[index];
    alternates[index].bin_count = jobs[index].bin_count;
    alternates[index].bytes     = jobs[index].bytes;
    alternates[index].mb_bits   = jobs[index].mb_bits;
    alternates[index].status    = jobs[index].status;
    alternates[index].idr       = jobs[index].idr;
    alternates[index].variant   = jobs[index].variant;
    jobs[index].bin_count       = other.bin_count;
    jobs[index].bytes           = other.bytes;
    jobs[index].mb_bits         = other.mb_bits;
    jobs[index].status          = other.status;
    jobs[index].idr             = other.idr;
    jobs[index].variant         = other.variant;
  endfunction

  // the job takes the model's run with the idr_pic_id that the reports decide
  function automatic void decide_idr(int unsigned index, int unsigned status);
    int unsigned idr;
    idr = idr_rule.next(status == FRAME_COMPLETE || status == FRAME_CAP_REACHED,
                        jobs[index].after_abort);
    if (alternates.exists(index)) begin
      if (idr != jobs[index].idr) begin
        swap_runs(index);
        load_mb_bits(index);
      end
      other_mb_bits.delete(index);
      $display("%s: %s reports %0d and takes idr_pic_id %0d", case_name, jobs[index].name, status,
               idr);
    end else if (idr != jobs[index].idr) begin
      fail($sformatf(
           "%s takes idr_pic_id %0d by its reports, the model coded it with %0d only",
           jobs[index].name,
           idr,
           jobs[index].idr
           ));
    end
  endfunction

  // byte cap lag: in steady state alr_rc never waits for the count of macroblock n - 16
  longint unsigned cap_left_cycle   [int unsigned];
  longint unsigned cap_stall_cycle;
  longint unsigned cap_wait_cycles;
  longint unsigned cap_steady_waits;
  int unsigned     cap_key;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_left_cycle.delete();
      cap_stall_cycle <= 0;
    end else begin
      if (u_dut.out_valid && !u_dut.out_ready) cap_stall_cycle <= cycle;
      if ((u_dut.fd_mb_valid && u_dut.fd_mb_ready)
          || (u_dut.chroma_mb_valid && u_dut.chroma_mb_ready)) begin
        cap_key                 = {u_dut.loop_mb.cd.pos.job, u_dut.loop_mb.cd.pos.mb_addr};
        cap_left_cycle[cap_key] = cycle;
      end
      if (u_dut.u_rc.cap_wait && !u_dut.flush) begin
        cap_wait_cycles++;
        if (u_dut.u_rc.two_mb_r.pos.mb_addr >= 32) begin
          cap_key = {u_dut.u_rc.two_mb_r.pos.job, u_dut.u_rc.two_mb_r.pos.mb_addr - 17'd16};
          if (cap_left_cycle.exists(cap_key) && cap_stall_cycle < cap_left_cycle[cap_key]) begin
            cap_steady_waits++;
            fail($sformatf(
                 "alr_rc waits in steady state for the count of macroblock %0d",
                 u_dut.u_rc.two_mb_r.pos.mb_addr - 17'd16
                 ));
          end
        end
      end
    end
  end

  final begin
    $display("alr_rc waited %0d cycles for stream counts, %0d of them in steady state",
             cap_wait_cycles, cap_steady_waits);
  end

  // waits that end early on a reset
  task automatic wait_cycles(int unsigned cycles);
    for (int unsigned i = 0; i < cycles && !reset_hit; i++) begin
      @(posedge clk);
    end
  endtask

  task automatic reg_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, input bit refuse, output logic [31:0] rdata);
    apb_result_t result;
    rdata = '0;
    if (reset_hit) begin
      return;
    end
    apb.transfer(write, addr, wdata, 4'hf, result);
    if (result.dropped || reset_hit) begin
      return;
    end
    if (result.error != refuse) begin
      fail($sformatf("PSLVERR %0d at 0x%03h, expected %0d", result.error, addr, refuse));
    end
    if (write && addr == REG_JOB_PUSH && result.waits != PUSH_WAIT_STATES) begin
      fail($sformatf(
           "push completed after %0d wait states, expected %0d", result.waits, PUSH_WAIT_STATES));
    end
    if (!(write && addr == REG_JOB_PUSH) && result.waits != 0) begin
      fail($sformatf("access at 0x%03h took %0d wait states", addr, result.waits));
    end
    rdata = result.data;
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, addr, data, 1'b0, unused);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    reg_access(1'b0, addr, '0, 1'b0, data);
  endtask

  // file access
  function automatic void load_bytes(string path, ref logic [7:0] data[$]);
    int fd;
    int value;
    data.delete();
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ((
    value = $fgetc(fd)
    ) >= 0) begin
      data.push_back(value[7:0]);
    end
    $fclose(fd);
  endfunction

  function automatic longint file_size(string path);
    int     fd;
    longint size;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      return -1;
    end
    void'($fseek(fd, 0, 2));
    size = longint'($ftell(fd));
    $fclose(fd);
    return size;
  endfunction

  function automatic string job_file(int unsigned index, string suffix);
    return $sformatf("%s/job_%0d%s", case_dir, index, suffix);
  endfunction

  // the model's output for the idr_pic_id that the job was given
  function automatic string model_file(int unsigned index, string suffix);
    return job_file(index, {jobs[index].variant, suffix});
  endfunction

  // the ring reader takes bytes up to the last RING_WRPTR read, and the host passes its
  // pointer back through RING_RDPTR
  task automatic read_ring();
    logic [31:0] wrptr;
    reg_read(REG_RING_WRPTR, wrptr);
    if (reset_hit) begin
      return;
    end
    if (longint'(wrptr) >= ring_size) begin
      fail($sformatf("RING_WRPTR %0d outside a ring of %0d bytes", wrptr, ring_size));
      return;
    end
    if (write_bound_distance(wrptr) > write_bound_distance(responded_bound())) begin
      fail($sformatf(
           "RING_WRPTR %0d passes the last burst with a response, which ends at %0d",
           wrptr,
           responded_bound()
           ));
    end
    if (wrptr != host_wrptr) begin
      host_wrptr    = wrptr;
      last_progress = cycle;
    end
    while (u_ring.host_bytes.size() != 0) begin
      stream.push_back(8'(u_ring.host_bytes.pop_front()));
    end
    if (longint'(reader_rdptr) != rdptr) begin
      rdptr = longint'(reader_rdptr);
      reg_write(REG_RING_RDPTR, 32'(rdptr));
      last_progress = cycle;
    end
  endtask

  function automatic longint unsigned responded_bound();
    if (responded_count == restart_responses) begin
      return 0;
    end
    return (longint'(responded_end) - longint'(ring_base)) % ring_size;
  endfunction

  function automatic longint unsigned write_bound_distance(longint unsigned offset);
    return (offset + ring_size - longint'(host_wrptr)) % ring_size;
  endfunction

  // one frame against the model, then through ffmpeg
  task automatic check_frame(int unsigned index, longint unsigned first, longint unsigned bytes);
    host_job_t       job;
    logic      [7:0] expected     [$];
    logic      [7:0] decoded      [$];
    logic      [7:0] recon        [$];
    string           stream_path;
    string           decoded_path;
    string           error_path;
    string           command;
    longint          frame_bytes;
    int              fd;
    int              status;
    job         = jobs[index];
    frame_bytes = longint'(job.width * job.height * 3 / 2);
    load_bytes(model_file(index, ".264"), expected);
    if (bytes != expected.size()) begin
      fail($sformatf("%s: %0d bytes reported, model wrote %0d", job.name, bytes, expected.size()));
    end
    for (longint unsigned i = 0; i < bytes && i < expected.size(); i++) begin
      if (stream[first+i] !== expected[i]) begin
        fail($sformatf(
             "%s: stream byte %0d is %02h, model %02h", job.name, i, stream[first+i], expected[i]));
        check_other_idr(index, first, bytes);
        break;
      end
    end

    stream_path  = job_file(index, "_rtl.264");
    decoded_path = job_file(index, "_rtl.yuv");
    error_path   = job_file(index, "_ffmpeg.txt");
    fd           = $fopen(stream_path, "wb");
    for (longint unsigned i = 0; i < bytes; i++) begin
      $fwrite(fd, "%c", stream[first+i]);
    end
    $fclose(fd);
    command = $sformatf(
        "ffmpeg -v error -nostdin -y -i %s -f rawvideo -pix_fmt yuv420p %s 2> %s",
        stream_path,
        decoded_path,
        error_path
    );
    status = $system(command);
    if (status != 0 || file_size(error_path) != 0) begin
      fail($sformatf("%s: ffmpeg exit %0d, messages in %s", job.name, status, error_path));
      return;
    end
    if (job.options[0]) begin
      load_bytes(decoded_path, decoded);
      load_bytes(model_file(index, ".yuv"), recon);
      if (decoded.size() != recon.size()) begin
        fail($sformatf(
             "%s: %0d bytes decoded, %0d reconstructed", job.name, decoded.size(), recon.size()));
        return;
      end
      for (int i = 0; i < decoded.size(); i++) begin
        if (decoded[i] != recon[i]) begin
          fail($sformatf(
               "%s: decoded byte %0d is %0d, reconstruction %0d", job.name, i, decoded[i], recon[i]
               ));
          break;
        end
      end
    end else if (file_size(decoded_path) != frame_bytes) begin
      fail($sformatf(
           "%s: %0d bytes decoded, expected %0d", job.name, file_size(decoded_path), frame_bytes));
    end
  endtask

  // the model's output with the other idr_pic_id, for a job coded with both
  function automatic string other_file(int unsigned index, string suffix);
    return job_file(index, {alternates[index].variant, suffix});
  endfunction

  function automatic bit stream_matches(longint unsigned first, longint unsigned bytes,
                                        const ref logic [7:0] model[$]);
    if (model.size() < bytes) begin
      return 1'b0;
    end
    for (longint unsigned i = 0; i < bytes; i++) begin
      if (stream[first+i] !== model[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // a frame that equals the model's stream with the other idr_pic_id
  task automatic check_other_idr(int unsigned index, longint unsigned first,
                                 longint unsigned bytes);
    logic [7:0] other[$];
    if (!alternates.exists(index)) begin
      return;
    end
    load_bytes(other_file(index, ".264"), other);
    if (other.size() != bytes || !stream_matches(first, bytes, other)) begin
      return;
    end
    $display("%s: %s: the frame is the model's stream with idr_pic_id %0d, expected %0d",
             case_name, jobs[index].name, alternates[index].idr, jobs[index].idr);
  endtask

  function automatic result_t summarize(int unsigned index, frame_stat_t stat);
    result_t   result;
    host_job_t job;
    real       interval;
    job = jobs[index];
    result.label = job.name;
    result.qp = job.qp;
    result.width = job.width;
    result.mbs = job.mbs;
    result.loop_average = stat.intervals ? real'(stat.loop_sum) / stat.intervals : 0.0;
    result.loop_cycles = real'(stat.loop_sum);
    result.intervals = real'(stat.intervals);
    result.loop_max = real'(stat.loop_max);
    result.loop_max_mb = stat.loop_max_mb;
    result.slot_wait = real'(stat.slot_wait);
    result.loop_empty = real'(stat.loop_empty);
    result.window = real'(stat.done_cycle - stat.window_start);
    result.end_to_end = result.window / job.mbs;
    result.bins_per_mb = real'(job.bin_count) / job.mbs;
    result.bins_per_cycle = stat.coder_cycles ? real'(stat.bin_count) / stat.coder_cycles : 0.0;
    result.bins_per_clocked = stat.coder_clocked ? real'(stat.bin_count) / stat.coder_clocked : 0.0;
    result.coded_bins = real'(stat.bin_count);
    result.coder_cycles = real'(stat.coder_cycles);
    result.output_stall = real'(stat.output_stall);
    result.input_starve = real'(stat.input_starve);
    result.alternating = job.alternating;
    result.entropy_bound = stat.coder_cycles >= 0.9 * result.window;
    interval = real'(PIPELINE_RATE * job.mbs);
    result.interval = result.window > interval ? result.window : interval;
    for (int d = 0; d < DUTY_UNITS; d++) begin
      result.enabled[d] = real'(stat.enabled[d]);
    end
    for (int d = 0; d < 2; d++) begin
      result.loop_enabled[d] = real'(stat.loop_enabled[d]);
    end
    return result;
  endfunction

  // reports are checked in push order once their bytes have been read
  task automatic verify_reports();
    while (to_verify.size() != 0 && !reset_hit) begin
      report_t report;
      report = to_verify[0];
      if (report.status == FRAME_COMPLETE || report.status == FRAME_CAP_REACHED) begin
        if (report.offset != frame_start % ring_size) begin
          fail($sformatf(
               "%s starts at ring offset %0d, expected %0d",
               jobs[report.job].name,
               report.offset,
               frame_start % ring_size
               ));
        end
        if (stream.size() < frame_start + report.bytes) begin
          break;
        end
        check_frame(report.job, frame_start, report.bytes);
        check_mb_bits(report.job);
        if (jobs[report.job].byte_cap != 0 && report.bytes > jobs[report.job].byte_cap) begin
          fail($sformatf(
               "%s: %0d bytes in the ring, above the byte cap of %0d",
               jobs[report.job].name,
               report.bytes,
               jobs[report.job].byte_cap
               ));
        end
        if (jobs[report.job].target_bits != 0) begin
          $display("%s: %s is %0d bits with %0d macroblock bits, target %0d", case_name,
                   jobs[report.job].name, 8 * report.bytes, jobs[report.job].mb_bits,
                   jobs[report.job].target_bits);
        end
        if (report.stat.valid) begin
          check_channel_bins(report.job, report.stat);
        end
        if (report.stat.valid) begin
          case_results.push_back(summarize(report.job, report.stat));
        end
        frame_start += report.bytes;
      end else begin
        longint unsigned       stop;
        logic            [7:0] expected[$];
        logic            [7:0] other   [$];
        logic            [7:0] part    [$];
        stop = frame_start + (report.offset + ring_size - frame_start % ring_size) % ring_size;
        if (stream.size() < stop) begin
          break;
        end
        if (report.bytes != 0) begin
          fail($sformatf("%s: aborted with %0d bytes reported", jobs[report.job].name, report.bytes
               ));
        end
        if (stop > frame_start) begin
          foreach (to_verify[i]) begin
            if (to_verify[i].status != FRAME_COMPLETE && to_verify[i].status != FRAME_CAP_REACHED &&
                to_verify[i].status != FRAME_CANCELLED)
            begin
              load_bytes(model_file(to_verify[i].job, ".264"), part);
              expected = {expected, part};
              if (alternates.exists(to_verify[i].job)) begin
                load_bytes(other_file(to_verify[i].job, ".264"), part);
              end
              other = {other, part};
            end
          end
          for (longint unsigned i = frame_start; i < stop; i++) begin
            if (i - frame_start >= expected.size() || stream[i] !== expected[i-frame_start]) begin
              fail($sformatf(
                   "%s: byte %0d of the partly written frame differs from the model",
                   jobs[report.job].name,
                   i - frame_start
                   ));
              if (stream_matches(frame_start, stop - frame_start, other)) begin
                $display(
                    "%s: %s: the partly written bytes are the model's with the other idr_pic_id",
                    case_name, jobs[report.job].name);
              end
              break;
            end
          end
          $display("%s: %0d bytes of %s written before the abort", case_name, stop - frame_start,
                   jobs[report.job].name);
        end
        frame_start = stop;
      end
      void'(to_verify.pop_front());
      last_progress = cycle;
    end
  endtask

  // abort reports follow the cause and whether the frame had started
  function automatic void check_status(queued_t entry, int unsigned status);
    bit started;
    started = u_meter.slot_started[entry.slot];
    if (status == FRAME_COMPLETE || status == FRAME_CAP_REACHED) begin
      if (status != jobs[entry.job].status) begin
        fail($sformatf(
             "%s reports %0d, model %0d", jobs[entry.job].name, status, jobs[entry.job].status));
      end
      return;
    end
    if (!aborting) begin
      fail($sformatf("%s reports status %0d outside an abort", jobs[entry.job].name, status));
    end
    if (!started) begin
      if (status != FRAME_CANCELLED) begin
        fail($sformatf(
             "%s had not started and reports %0d, expected cancelled", jobs[entry.job].name, status
             ));
      end
      return;
    end
    if (!((status == FRAME_ABORTED && abort_by_host) ||
          (status == FRAME_READ_ERROR && abort_read_error) ||
          (status == FRAME_WRITE_ERROR && abort_write_error))) begin
      fail($sformatf(
           "%s reports %0d, abort by host %0d, read error %0d, write error %0d",
           jobs[entry.job].name,
           status,
           abort_by_host,
           abort_read_error,
           abort_write_error
           ));
    end
    if (abort_status_seen != 0 && abort_status_seen != status) begin
      fail($sformatf(
           "%s reports %0d, an earlier frame of the same abort %0d",
           jobs[entry.job].name,
           status,
           abort_status_seen
           ));
    end
    abort_status_seen = status;
    read_error_reported |= status == FRAME_READ_ERROR;
    write_error_reported |= status == FRAME_WRITE_ERROR;
  endfunction

  task automatic read_reports();
    forever begin
      logic    [31:0] info;
      logic    [31:0] offset;
      logic    [31:0] bytes;
      report_t        report;
      queued_t        entry;
      reg_read(REG_REPORT_INFO, info);
      if (reset_hit || !info[0]) begin
        return;
      end
      reg_read(REG_REPORT_OFFSET, offset);
      reg_read(REG_REPORT_BYTES, bytes);
      if (queued.size() == 0) begin
        fail("report with no job allocated");
        return;
      end
      entry = queued[0];
      if (info[5:4] != entry.slot[1:0]) begin
        fail($sformatf(
             "report for slot %0d, oldest job %s is in slot %0d",
             info[5:4],
             jobs[entry.job].name,
             entry.slot
             ));
      end
      report.job    = entry.job;
      report.status = info[10:8];
      report.offset = offset;
      report.bytes  = bytes;
      report.stat   = u_meter.take(info[5:4]);
      decide_idr(entry.job, report.status);
      check_status(entry, report.status);
      u_meter.release_slot(info[5:4]);
      reg_write(REG_REPORT_POP, 32'h0);
      if (reset_hit) begin
        return;
      end
      void'(queued.pop_front());
      to_verify.push_back(report);
      last_progress = cycle;
    end
  endtask

  // interrupt causes, with o_irq checked one cycle after the read
  task automatic read_interrupts(output bit frame_done, output bit abort_done);
    logic [31:0] causes;
    logic [31:0] errors;
    frame_done = 1'b0;
    abort_done = 1'b0;
    reg_read(REG_IRQ_STATUS, causes);
    if (reset_hit || causes[2:0] == 3'b000) begin
      return;
    end
    @(negedge clk);
    if (!irq) begin
      fail($sformatf("IRQ_STATUS %03b with every cause enabled, o_irq low", causes[2:0]));
    end
    @(posedge clk);
    reg_write(REG_IRQ_STATUS, causes);
    if ((causes & IRQ_ERROR) != 0) begin
      reg_read(REG_ERROR, errors);
      if ((errors & ERROR_READ_BUS) != 0) begin
        if (!read_error_armed) begin
          fail("read bus error with no error range set");
        end
        abort_read_error = 1'b1;
        aborting         = 1'b1;
      end
      if ((errors & ERROR_WRITE_BUS) != 0) begin
        if (!write_error_armed) begin
          fail("write bus error with no error range set");
        end
        abort_write_error = 1'b1;
        aborting          = 1'b1;
      end
      if ((errors & ~(ERROR_READ_BUS | ERROR_WRITE_BUS)) != 0) begin
        fail($sformatf("unexpected ERROR %05b", errors[4:0]));
      end
      reg_write(REG_ERROR, errors);
    end
    frame_done = (causes & IRQ_FRAME_DONE) != 0;
    abort_done = (causes & IRQ_ABORT_DONE) != 0;
  endtask

  task automatic write_shadow(int unsigned index, logic [31:0] value);
    if (shadow[index] !== value) begin
      reg_write(REG_LUMA_ADDR + 12'(4 * index), value);
      shadow[index] = value;
    end
  endtask

  task automatic push_refused(logic [31:0] expected_error);
    logic [31:0] unused;
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [31:0] errors;
    reg_read(REG_STATUS, status_before);
    reg_access(1'b1, REG_JOB_PUSH, '0, 1'b1, unused);
    reg_read(REG_STATUS, status_after);
    reg_read(REG_ERROR, errors);
    if (reset_hit) begin
      return;
    end
    if (status_after[2:0] != status_before[2:0]) begin
      fail($sformatf(
           "refused push changed ALLOCATED from %0d to %0d", status_before[2:0], status_after[2:0]
           ));
    end
    if ((errors & expected_error) != expected_error) begin
      fail($sformatf(
           "refused push left ERROR %05b, expected bit %05b", errors[4:0], expected_error[4:0]));
    end
    reg_write(REG_ERROR, errors);
    reg_write(REG_IRQ_STATUS, IRQ_ERROR);
  endtask

  task automatic try_push();
    host_job_t          job;
    logic        [31:0] values [SHADOW_REGS];
    logic        [31:0] data;
    apb_result_t        result;
    if (pending.size() == 0 || aborting) begin
      return;
    end
    job = jobs[pending[0]];
    values = '{
        job.luma_addr,
        job.chroma_addr,
        job.luma_stride,
        job.chroma_stride,
        job.size,
        job.slice_mbs,
        job.qp_reg,
        job.target_bits,
        job.byte_cap,
        job.options
    };
    if (job.accept && queued.size() == JOB_SLOTS) begin
      if (job.full_push) begin
        for (int r = 0; r < SHADOW_REGS; r++) begin
          write_shadow(r, values[r]);
        end
        push_refused(ERROR_PUSH_FULL);
        jobs[pending[0]].full_push = 1'b0;
        $display("%s: push with four jobs allocated refused", case_name);
      end
      return;
    end
    for (int r = 0; r < SHADOW_REGS; r++) begin
      write_shadow(r, values[r]);
    end
    if (!job.accept) begin
      push_refused(ERROR_PUSH_INVALID);
      if (!reset_hit) begin
        $display("%s: invalid job %s refused", case_name, job.name);
        void'(pending.pop_front());
      end
      return;
    end
    if (reset_hit) begin
      return;
    end
    apb.transfer(1'b1, REG_JOB_PUSH, '0, 4'hf, result);
    if (result.dropped || reset_hit) begin
      return;
    end
    if (result.waits != PUSH_WAIT_STATES) begin
      fail($sformatf(
           "push completed after %0d wait states, expected %0d", result.waits, PUSH_WAIT_STATES));
    end
    if (result.error) begin
      // an error response may have started an abort just before the push
      reg_read(REG_STATUS, data);
      if (!data[STATUS_ABORTING_BIT]) begin
        fail($sformatf("push of %s refused", job.name));
      end
      reg_read(REG_ERROR, data);
      reg_write(REG_ERROR, data & ERROR_PUSH_INVALID);
      aborting = 1'b1;
      return;
    end
    queued.push_back('{job: pending[0], slot: next_slot});
    slot_job[next_slot]          = pending[0];
    jobs[pending[0]].after_abort = abort_since_push;
    abort_since_push             = 1'b0;
    next_slot                    = (next_slot + 1) % JOB_SLOTS;
    void'(pending.pop_front());
    last_progress = cycle;
  endtask

  // one round of the host loop
  task automatic service();
    bit              frame_done;
    bit              abort_done;
    longint unsigned progress_before;
    progress_before = last_progress;
    try_push();
    read_interrupts(frame_done, abort_done);
    if (frame_done) begin
      read_reports();
    end
    read_ring();
    verify_reports();
    if (abort_done && !reset_hit) begin
      aborting          = 1'b0;
      abort_by_host     = 1'b0;
      abort_read_error  = 1'b0;
      abort_write_error = 1'b0;
      abort_status_seen = 0;
      check_idle_after_abort();
    end
    if (progress_before == last_progress) begin
      wait_cycles($urandom_range(16, 4));
    end
    if (cycle - last_progress > STALL_LIMIT) begin
      dump_state();
      $fatal(1, "%s: no progress for %0d cycles", case_name, STALL_LIMIT);
    end
  endtask

  task automatic check_idle_after_abort();
    logic [31:0] status;
    reg_read(REG_STATUS, status);
    if (!reset_hit && (status[STATUS_ABORTING_BIT] || status[6:4] != 0)) begin
      fail($sformatf("STATUS %04h after the abort ended", status[15:0]));
    end
  endtask

  function automatic void dump_state();
    $display("%s: %0d pending, %0d allocated, %0d reports to check, %0d bytes read, frame at %0d",
             case_name, pending.size(), queued.size(), to_verify.size(), stream.size(),
             frame_start);
    $display("%s: read bursts outstanding %0d, write bursts outstanding %0d, RING_WRPTR %0d",
             case_name, u_source.outstanding(), write_outstanding, host_wrptr);
    $display("%s: ring reader at %0d with %0d bytes taken, hold %0d, ring %h + %0d", case_name,
             reader_rdptr, u_ring.host_bytes.size(), u_ring.hold_cycles, ring_base, ring_size);
    $display("%s: unit idle %b busy %b flush %b, %0d frames started, %0d macroblocks left the loop",
             case_name, u_dut.unit_idle, u_dut.unit_busy, u_dut.flush, u_meter.starts,
             u_meter.info_count);
  endfunction

  task automatic drain();
    while (!reset_hit && (pending.size() != 0 || queued.size() != 0 || to_verify.size() != 0)) begin
      service();
    end
    if (read_error_armed && !read_error_reported) begin
      fail("read error range set but no frame reported a read error");
    end
    if (write_error_armed && !write_error_reported) begin
      fail("write error range set but no frame reported a write error");
    end
  endtask

  // reset and the first access after it
  always @(posedge clk) begin
    if (reset_armed && rst_n) begin
      bit fire;
      case (reset_mode)
        0: fire = cycle - reset_armed_at >= reset_arg;
        1: fire = u_source.outstanding() >= reset_arg;
        2: fire = write_outstanding >= reset_arg;
        default: fire = decision_busy(reset_arg);
      endcase
      if (fire) begin
        $display(
            "%s: reset at cycle %0d with %0d read and %0d write bursts outstanding, %0d macroblocks out of the loop, fd busy %0d",
            case_name, cycle, u_source.outstanding(), write_outstanding,
            u_meter.info_count - loop_base, u_dut.unit_busy[UNIT_FD]);
        reset_request = 1'b1;
        reset_hit     = 1'b1;
        reset_armed   = 1'b0;
      end
    end
    rst_n <= !reset_request;
  end

  task automatic after_reset();
    logic        [31:0] data;
    apb_result_t        first;
    int unsigned        idle_max;
    repeat ($urandom_range(20, 4)) @(posedge clk);
    host_wrptr = 0;

    // released at a falling edge, the first read sets up in the first cycle out of reset
    if (first_access_exact) begin
      @(negedge clk);
    end
    reset_request = 1'b0;
    @(posedge clk);
    reset_hit = 1'b0;
    idle_max  = apb.idle_max;
    if (first_access_exact) begin
      apb.idle_max = 0;
    end
    apb.transfer(1'b0, REG_ID, '0, 4'h0, first);
    apb.idle_max = idle_max;
    if (first.dropped || first.error || first.waits != 0 || first.data != ID_VALUE) begin
      fail($sformatf(
           "first access after reset: ID %08h, PSLVERR %0d, %0d wait states",
           first.data,
           first.error,
           first.waits
           ));
    end
    reg_read(REG_STATUS, data);
    if (data != 0) begin
      fail($sformatf("STATUS %08h after reset", data));
    end
    reg_read(REG_RING_WRPTR, data);
    if (data != 0) begin
      fail($sformatf("RING_WRPTR %0d after reset", data));
    end

    jobs_after_reset();
    reg_write(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ERROR | IRQ_ABORT_DONE);
    program_ring(ring_base, ring_size);
  endtask

  task automatic jobs_after_reset();
    queued.delete();
    to_verify.delete();
    next_slot         = 0;
    aborting          = 1'b0;
    abort_by_host     = 1'b0;
    abort_read_error  = 1'b0;
    abort_write_error = 1'b0;
    abort_status_seen = 0;
    u_ring.hold(0);
    pending.delete();
    for (int r = 0; r < SHADOW_REGS; r++) begin
      shadow[r] = '0;
    end
    shadow[6] = QP_RESET;
    read_address_open <= 1'b1;
    last_progress = cycle;
    idr_rule.restart();
    abort_since_push = 1'b0;
  endtask

  task automatic program_ring(addr_t base, longint unsigned size);
    reg_write(REG_RING_BASE, base);
    reg_write(REG_RING_SIZE, 32'(size));
    ring_base         = base;
    ring_size         = size;
    host_wrptr        = 0;
    restart_responses = responded_count;
    u_ring.restart();
    rdptr       = 0;
    frame_start = 0;
    stream.delete();
  endtask

  // the loop has let arg macroblocks out since the event was armed and fine decision is busy
  function automatic bit decision_busy(longint unsigned arg);
    return u_meter.info_count >= loop_base + arg && u_dut.unit_busy[UNIT_FD];
  endfunction

  // a stream count entered the cap stages of alr_rc, which keep it busy for the next eight
  // cycles, after the loop has let arg macroblocks out since the event was armed
  function automatic bit rate_busy(longint unsigned arg);
    return u_meter.info_count >= loop_base + arg && u_dut.u_rc.cap_valid_r[0];
  endfunction

  // unit state in the first cycle of each flush
  bit                    flush_seen_r;
  bit                    flush_started;
  logic [UNIT_COUNT-1:0] flush_busy;

  always @(posedge clk) begin
    if (rst_n && u_dut.flush && !flush_seen_r) begin
      flush_started = 1'b1;
      flush_busy    = u_dut.unit_busy;
    end
    flush_seen_r <= rst_n && u_dut.flush;
  end

  task automatic do_reset(int unsigned mode, longint unsigned arg);
    reset_mode     = mode;
    reset_arg      = arg;
    reset_armed_at = cycle;
    loop_base      = u_meter.info_count;
    reset_armed    = 1'b1;
    while (!reset_hit) begin
      if (pending.size() != 0 || queued.size() != 0 || to_verify.size() != 0) begin
        service();
      end else begin
        wait_cycles(1);
      end
      if (!reset_hit && cycle - reset_armed_at > STALL_LIMIT) begin
        fail($sformatf("reset condition %0d,%0d never met", mode, arg));
        reset_armed = 1'b0;
        return;
      end
    end
    after_reset();
    quiet_check("the reset");
  endtask

  localparam int unsigned ADDRESS_RELEASE = 64;

  // the jobs listed before the abort are pushed before its condition is tested
  task automatic do_abort(int unsigned mode, longint unsigned arg);
    longint unsigned since;
    bit              pushed;
    int unsigned     idle_min;
    int unsigned     idle_max;
    since     = cycle;
    loop_base = u_meter.info_count;
    if (mode == 2) begin
      u_ring.hold(32'hffff_ffff);
    end
    forever begin
      if (reset_hit) begin
        return;
      end
      pushed = pending.size() == 0 || queued.size() == JOB_SLOTS;
      if (!pushed) begin
        since = cycle;
      end else if (mode == 0 && cycle - since >= arg) begin
        break;
      end
      if (pushed && mode == 1 && u_source.outstanding() >= arg) begin
        break;
      end

      // the ring is large enough that the host can stay off the bus until the abort
      if (pushed && mode == 3) begin
        while (!decision_busy(
            arg
        ) && cycle - since <= STALL_LIMIT && !reset_hit) begin
          @(posedge clk);
        end
        if (decision_busy(arg)) begin
          break;
        end
      end
      if (pushed && mode == 4) begin
        while (!rate_busy(
            arg
        ) && cycle - since <= STALL_LIMIT && !reset_hit) begin
          @(posedge clk);
        end
        if (rate_busy(arg)) begin
          break;
        end
      end
      if (pushed && mode == 2 && cycle - last_beat_cycle >= arg &&
          (longint'(host_wrptr) + ring_size - rdptr) % ring_size > ring_size / 2) begin
        $display("%s: ring full, %0d of %0d bytes unread, no write for %0d cycles", case_name,
                 (longint'(host_wrptr) + ring_size - rdptr) % ring_size, ring_size,
                 cycle - last_beat_cycle);
        break;
      end
      if (cycle - since > STALL_LIMIT) begin
        fail($sformatf("abort condition %0d,%0d never met", mode, arg));
        break;
      end
      last_progress = cycle;
      service();
    end
    if (!aborting) begin
      abort_by_host = 1'b1;
    end
    aborting = 1'b1;
    $display(
        "%s: abort at cycle %0d with %0d read and %0d write bursts outstanding, %0d macroblocks out of the loop, fd busy %0d",
        case_name, cycle, u_source.outstanding(), write_outstanding,
        u_meter.info_count - loop_base, u_dut.unit_busy[UNIT_FD]);

    // the CTRL write goes out with no idle cycles, so that the flush starts within the cap stages
    if (mode == 4) begin
      idle_min      = apb.idle_min;
      idle_max      = apb.idle_max;
      apb.idle_min  = 0;
      apb.idle_max  = 0;
      flush_started = 1'b0;
      reg_write(REG_CTRL, 32'h1);
      apb.idle_min = idle_min;
      apb.idle_max = idle_max;
      wait_cycles(2);
      if (!reset_hit && flush_started && flush_busy[UNIT_RC]) begin
        $display("%s: alr_rc busy in the first cycle of the flush", case_name);
      end else if (!reset_hit) begin
        fail($sformatf("alr_rc idle in the first cycle of the flush (flush seen %0d)", flush_started
             ));
      end
    end else begin
      reg_write(REG_CTRL, 32'h1);
    end

    // a read address held back by the bus must still be taken for the abort to end
    if (!read_address_open) begin
      wait_cycles(ADDRESS_RELEASE);
      read_address_open <= 1'b1;
      @(posedge clk);
    end
    while (aborting && !reset_hit) begin
      service();
    end
    u_ring.hold(0);
    drain();
    if (!reset_hit) begin
      quiet_check("the abort");
    end
  endtask

  // register map as the header gives it, with the value read back after writing all ones
  localparam int unsigned PORT_REGS = 27;
  localparam logic [APB_ADDR_W-1:0] PORT_ADDR[PORT_REGS] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h040,
      12'h044,
      12'h048,
      12'h04C,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h068,
      12'h080,
      12'h084,
      12'h088,
      12'h08C
  };
  localparam logic [31:0] PORT_RESET[PORT_REGS] = '{
      32'h414C_5201,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0000_003E,
      32'h0,
      32'h0000_1000,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0033_001A,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };
  localparam logic [31:0] PORT_ONES[PORT_REGS] = '{
      32'h0,
      32'h0,
      32'h0,
      32'h0000_03FF,
      32'h0,
      32'h0000_0007,
      32'h0,
      32'h0000_00FF,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h1FFF_1FFF,
      32'h0001_FFFF,
      32'h013F_3F3F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0007_1F01,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };
  localparam bit [PORT_REGS-1:0] PORT_READ_ONLY = 27'h380_0805;
  localparam int unsigned PORT_UNMAPPED = 12;
  localparam logic [APB_ADDR_W-1:0] PORT_UNMAPPED_ADDR[PORT_UNMAPPED] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h030,
      12'h03C,
      12'h06C,
      12'h07C,
      12'h090,
      12'hFFC,
      12'h041,
      12'h042,
      12'h043
  };
  localparam logic [APB_ADDR_W-1:0] REG_CHROMA_ADDR = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_LUMA_STRIDE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CHROMA_STRIDE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_SIZE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_SLICE_MBS = 12'h054;
  localparam int unsigned PORT_POLL_LIMIT = 2000;
  localparam int unsigned PORT_READ_LATENCY = 400;

  // one transfer with its expected response, wait states and read data
  task automatic port_check(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, input logic [3:0] strb, input bit refuse,
                            input logic [31:0] expected, input logic [31:0] mask = '1,
                            input int waits = -1);
    apb_result_t result;
    if (waits < 0) begin
      waits = (write && addr == REG_JOB_PUSH) ? PUSH_WAIT_STATES : 0;
    end
    apb.transfer(write, addr, wdata, strb, result);
    if (result.dropped || result.error != refuse || result.waits != waits
        || (!write && (result.data & mask) !== expected)) begin
      fail($sformatf(
           "%s 0x%03h, data %08h, strobes %h: PSLVERR %0d, %0d wait states, read %08h, expected %0d, %0d, %08h under %08h",
           write ? "write" : "read",
           addr,
           wdata,
           strb,
           result.error,
           result.waits,
           result.data,
           refuse,
           waits,
           expected,
           mask
           ));
    end
  endtask

  task automatic port_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    apb_result_t result;
    apb.transfer(1'b0, addr, '0, 4'h0, result);
    data = result.data;
  endtask

  // o_irq keeps its level in the cycle after the transfer and takes the new one a cycle later
  task automatic expect_irq_step(bit level, string what);
    @(negedge clk);
    if (irq == level) begin
      fail($sformatf("o_irq already %0d in the cycle after %s", level, what));
    end
    @(negedge clk);
    if (irq != level) begin
      fail($sformatf("o_irq not %0d one cycle after %s", level, what));
    end
    @(posedge clk);
  endtask

  // released at a falling edge, so that the next transfer sets up in the first cycle out of reset
  task automatic port_reset();
    @(negedge clk);
    models_hold   = 1'b1;
    reset_request = 1'b1;
    repeat (6) @(negedge clk);
    reset_request = 1'b0;
    @(posedge clk);
    models_hold = 1'b0;
  endtask

  // the register port at the top level, from reset values to a job that meets an abort
  task automatic check_ports();
    logic        [31:0] data;
    logic        [31:0] wrptr;
    int unsigned        polls;
    int                 rise;
    apb.idle_max = 0;

    // a pending interrupt is dropped by the reset
    port_check(1'b1, REG_IRQ_ENABLE, IRQ_ERROR, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_REPORT_POP, '0, 4'hf, 1'b1, '0);
    expect_irq_step(1'b1, "a refused pop");
    port_reset();

    // first transfer in the first cycle out of reset, then every reset value
    port_check(1'b1, REG_LUMA_ADDR, 32'h1234_5670, 4'hf, 1'b0, '0);
    if (irq) begin
      fail("o_irq high after the reset");
    end
    for (int r = 0; r < PORT_REGS; r++) begin
      port_check(1'b0, PORT_ADDR[r], '0, 4'h0, 1'b0,
                 PORT_ADDR[r] == REG_LUMA_ADDR ? 32'h1234_5670 : PORT_RESET[r]);
    end

    // a push as the first transfer out of reset, refused on the reset shadows
    port_reset();
    port_check(1'b1, REG_JOB_PUSH, '0, 4'hf, 1'b1, '0);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, ERROR_PUSH_INVALID);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, '0);
    port_reset();

    // unlisted bits read as zero
    for (int r = 0; r < PORT_REGS; r++) begin
      if (PORT_ONES[r] != 0) begin
        port_check(1'b1, PORT_ADDR[r], '1, 4'hf, 1'b0, '0);
        port_check(1'b0, PORT_ADDR[r], '0, 4'h0, 1'b0, PORT_ONES[r]);
        port_check(1'b1, PORT_ADDR[r], PORT_RESET[r], 4'hf, 1'b0, '0);
      end
    end

    // unmapped and unaligned addresses, read-only registers
    port_check(1'b1, REG_LUMA_ADDR, 32'h0000_0100, 4'hf, 1'b0, '0);
    for (int a = 0; a < PORT_UNMAPPED; a++) begin
      port_check(1'b0, PORT_UNMAPPED_ADDR[a], '0, 4'h0, 1'b1, '0);
      port_check(1'b1, PORT_UNMAPPED_ADDR[a], 32'hFFFF_FFF0, 4'hf, 1'b1, '0);
    end
    for (int r = 0; r < PORT_REGS; r++) begin
      if (PORT_READ_ONLY[r]) begin
        port_check(1'b1, PORT_ADDR[r], 32'h5A5A_5A5A, 4'hf, 1'b1, '0);
        port_check(1'b0, PORT_ADDR[r], '0, 4'h0, 1'b0, PORT_RESET[r]);
      end
    end
    port_check(1'b0, REG_LUMA_ADDR, '0, 4'h0, 1'b0, 32'h0000_0100);

    // partial strobes are refused everywhere without an error bit, reads ignore them
    port_check(1'b1, REG_LUMA_ADDR, 32'h0000_0200, 4'h1, 1'b1, '0);
    port_check(1'b1, REG_LUMA_ADDR, 32'h0000_0200, 4'h0, 1'b1, '0);
    port_check(1'b1, REG_CTRL, 32'h1, 4'h1, 1'b1, '0);
    port_check(1'b1, REG_REPORT_POP, '0, 4'h3, 1'b1, '0);
    port_check(1'b1, REG_IRQ_ENABLE, 32'h7, 4'he, 1'b1, '0);
    port_check(1'b1, REG_JOB_PUSH, '0, 4'h7, 1'b1, '0);
    port_check(1'b0, REG_LUMA_ADDR, '0, 4'h5, 1'b0, 32'h0000_0100);
    port_check(1'b0, REG_ID, '0, 4'hf, 1'b0, ID_VALUE);

    // write-only registers read as zero without a side effect
    port_check(1'b0, REG_CTRL, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_JOB_PUSH, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_REPORT_POP, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, '0);

    // a cause with its enable off, then enabled, cleared in ERROR alone, then in IRQ_STATUS
    port_check(1'b1, REG_REPORT_POP, '0, 4'hf, 1'b1, '0);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, 32'h10);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, 32'h10);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, IRQ_ERROR);
    if (irq) begin
      fail("o_irq high with every enable off");
    end
    port_check(1'b1, REG_IRQ_ENABLE, IRQ_ERROR, 4'hf, 1'b0, '0);
    expect_irq_step(1'b1, "the enable");
    port_check(1'b1, REG_ERROR, 32'hFFFF_FFEF, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, 32'h10);
    port_check(1'b1, REG_ERROR, 32'h10, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_IRQ_STATUS, 32'hFFFF_FFFD, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, IRQ_ERROR);
    if (!irq) begin
      fail("o_irq fell while its cause was still recorded");
    end
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
    expect_irq_step(1'b0, "the clear");
    port_check(1'b1, REG_REPORT_POP, '0, 4'hf, 1'b1, '0);
    expect_irq_step(1'b1, "a refused pop with its cause enabled");
    port_check(1'b1, REG_IRQ_ENABLE, '0, 4'hf, 1'b0, '0);
    expect_irq_step(1'b0, "the enable cleared");
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_ERROR, '1, 4'hf, 1'b0, '0);

    // aborts with nothing queued, and CTRL writes that start none
    port_check(1'b1, REG_CTRL, 32'h0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CTRL, 32'hFFFF_FFFE, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h0000_3000);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, IRQ_ABORT_DONE);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_REPORT_INFO, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_IRQ_STATUS, IRQ_ABORT_DONE, 4'hf, 1'b0, '0);

    // ABORT_DONE is recorded at the second edge after the CTRL write, o_irq rises a cycle later
    port_check(1'b1, REG_IRQ_ENABLE, IRQ_ABORT_DONE, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    rise = -1;
    for (int k = 0; k < 8 && rise < 0; k++) begin
      @(negedge clk);
      if (irq) begin
        rise = k;
      end
    end
    if (rise != 3) begin
      fail($sformatf("o_irq rose %0d cycles after the CTRL write of an idle abort, expected 3", rise
           ));
    end
    @(posedge clk);
    port_check(1'b1, REG_IRQ_STATUS, IRQ_ABORT_DONE, 4'hf, 1'b0, '0);
    expect_irq_step(1'b0, "the clear of ABORT_DONE");

    // a clear that completes at that edge meets the set, and the set wins
    port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_IRQ_STATUS, IRQ_ABORT_DONE, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, IRQ_ABORT_DONE);
    port_check(1'b1, REG_IRQ_STATUS, IRQ_ABORT_DONE, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_IRQ_ENABLE, '0, 4'hf, 1'b0, '0);

    // ring values that are refused, and the read pointer restarted by an accepted write
    port_check(1'b1, REG_RING_BASE, 32'h4000_0020, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_SIZE, 32'h0000_0FC0, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_SIZE, 32'h0000_1010, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_SIZE, 32'h8000_0040, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_SIZE, 32'h0, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_RDPTR, 32'h0000_1000, 4'hf, 1'b1, '0);
    port_check(1'b0, REG_RING_BASE, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_RING_SIZE, '0, 4'h0, 1'b0, 32'h0000_1000);
    port_check(1'b0, REG_RING_RDPTR, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_RING_RDPTR, 32'h0000_0FFF, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_RING_RDPTR, '0, 4'h0, 1'b0, 32'h0000_0FFF);
    port_check(1'b1, REG_RING_SIZE, 32'h8000_0000, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_RING_SIZE, '0, 4'h0, 1'b0, 32'h8000_0000);
    port_check(1'b0, REG_RING_RDPTR, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_RING_RDPTR, 32'h7FFF_FFC0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_RING_BASE, 32'h4000_0000, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_RING_RDPTR, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_RING_SIZE, 32'(ring_size), 4'hf, 1'b0, '0);
    port_check(1'b0, REG_RING_BASE, '0, 4'h0, 1'b0, 32'h4000_0000);
    port_check(1'b0, REG_RING_WRPTR, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, '0);
    ring_base = addr_t'(32'h4000_0000);
    u_ring.restart();

    // a job allocated: ring configuration refused, the read pointer still accepted
    u_source.load_nv12_pattern(7, 64, 64, 32'h2000_0000, 64, 32'h2080_0000, 64);
    u_source.latency_min = PORT_READ_LATENCY;
    u_source.latency_max = PORT_READ_LATENCY;
    port_check(1'b1, REG_LUMA_ADDR, 32'h2000_0000, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CHROMA_ADDR, 32'h2080_0000, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_LUMA_STRIDE, 32'd64, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CHROMA_STRIDE, 32'd64, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_SIZE, 32'h0040_0040, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_SLICE_MBS, 32'd16, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_JOB_PUSH, '0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_JOB_PUSH, '0, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h2, 32'h7);
    port_check(1'b1, REG_RING_BASE, 32'h4100_0000, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_SIZE, 32'h0000_1000, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_RDPTR, '0, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_RING_BASE, '0, 4'h0, 1'b0, 32'h4000_0000);
    port_check(1'b0, REG_RING_SIZE, '0, 4'h0, 1'b0, 32'(ring_size));
    polls = 0;
    do begin
      port_read(REG_STATUS, data);
      polls++;
    end while (data[6:4] == 0 && polls < PORT_POLL_LIMIT);
    if (data[6:4] != 1) begin
      fail($sformatf("the job did not start, STATUS %04h", data[15:0]));
    end
    polls = 0;
    while (u_source.outstanding() == 0 && polls < PORT_POLL_LIMIT) begin
      @(posedge clk);
      polls++;
    end

    // the reads keep the abort going: a push and ring configuration are refused meanwhile
    port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h3012, 32'h3077);
    port_check(1'b1, REG_JOB_PUSH, '0, 4'hf, 1'b1, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h3012, 32'h3077);
    port_check(1'b1, REG_RING_BASE, 32'h4100_0000, 4'hf, 1'b1, '0);
    port_check(1'b1, REG_RING_RDPTR, '0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h3012, 32'h3077);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, ERROR_PUSH_INVALID);
    polls = 0;
    do begin
      port_read(REG_IRQ_STATUS, data);
      polls++;
    end while (!data[2] && polls < PORT_POLL_LIMIT);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, IRQ_FRAME_DONE | IRQ_ERROR | IRQ_ABORT_DONE);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h0000_0202);
    port_read(REG_RING_WRPTR, wrptr);
    port_check(1'b0, REG_REPORT_INFO, '0, 4'h0, 1'b0, 32'h0000_0201);
    port_check(1'b0, REG_REPORT_INFO, '0, 4'h0, 1'b0, 32'h0000_0201);
    port_check(1'b0, REG_REPORT_OFFSET, '0, 4'h0, 1'b0, wrptr);
    port_check(1'b0, REG_REPORT_BYTES, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_REPORT_POP, '0, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h0000_0101);
    port_check(1'b0, REG_REPORT_INFO, '0, 4'h0, 1'b0, 32'h0000_0511);
    port_check(1'b0, REG_REPORT_OFFSET, '0, 4'h0, 1'b0, wrptr);
    port_check(1'b0, REG_REPORT_BYTES, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_REPORT_POP, '0, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_REPORT_INFO, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_RING_BASE, 32'h4000_0000, 4'hf, 1'b0, '0);

    ports_checked = 1'b1;

    // after the abort nothing is outstanding, so the block is reset alone
    apb.idle_max  = 2;
    set_bus_defaults();
    models_hold   = 1'b1;
    reset_request = 1'b1;
    reset_hit     = 1'b1;
    after_reset();
    models_hold = 1'b0;
  endtask

  // register transfers that meet hardware updates, placed from the bus handshake that causes them
  localparam int unsigned SOURCE_READ_ERROR = 0;
  localparam int unsigned SOURCE_WRITE_ERROR = 1;
  localparam int unsigned SOURCE_REPORT = 2;
  localparam int unsigned SOURCE_ABORT_END = 3;
  localparam int unsigned SOURCES = 4;
  localparam int unsigned ACCESSES = 6;
  localparam string SOURCE_NAME[SOURCES] = '{
      "a read error",
      "a write error",
      "a frame report",
      "the end of an abort"
  };
  localparam logic [31:0] TRIAL_LUMA = 32'h3000_0000;
  localparam logic [31:0] TRIAL_CHROMA = 32'h3080_0000;
  localparam int unsigned TRIAL_SIDE = 16;
  localparam int unsigned TRIAL_CALIBRATION = 30;
  localparam int unsigned TRIAL_QUIET = 500;
  localparam int unsigned TRIAL_SETTLE = 400;
  localparam int unsigned TRIAL_LIMIT = 20_000;
  localparam int unsigned TRIAL_FLUSH = 200;
  localparam logic [APB_ADDR_W-1:0] REG_QP = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_TARGET_BITS = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_BYTE_CAP = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_OPTIONS = 12'h064;

  bit              trial_active = 1'b0;
  int unsigned     trial_source = 0;
  bit              trial_gate_r = 1'b0;
  longint unsigned trial_open_edge = 0;
  longint unsigned trial_done_edge = 0;
  longint unsigned trial_rises         [      $];
  longint unsigned trial_handshakes    [      $];
  logic            trial_irq_r = 1'b0;
  bit              trial_hit           [SOURCES] [ACCESSES];
  int unsigned     trial_count         [SOURCES] [ACCESSES];

  // edges are named by the cycle count sampled at them
  always @(posedge clk) begin
    bit gate;
    gate = trial_source == SOURCE_READ_ERROR ? read_open : response_trial_open;
    trial_gate_r <= gate;
    trial_irq_r  <= irq;
    if (trial_active) begin
      if (gate && !trial_gate_r) trial_open_edge <= cycle;
      if (irq && !trial_irq_r) trial_rises.push_back(cycle);
      if (apb_if.psel && apb_if.penable && apb_if.pready) trial_done_edge <= cycle;
      if (trial_source == SOURCE_READ_ERROR ? rvalid && rready : bvalid && bready) begin
        trial_handshakes.push_back(cycle);
      end
    end
  end

  function automatic int unsigned trial_accesses(int unsigned source);
    return source == SOURCE_REPORT ? 6 : 5;
  endfunction

  function automatic string access_name(int unsigned source, int unsigned access);
    if (source == SOURCE_ABORT_END) begin
      case (access)
        0: return "read of IRQ_STATUS";
        1: return "read of STATUS";
        2: return "read of REPORT_INFO";
        3: return "clear of IRQ_STATUS.ABORT_DONE";
        default: return "clear of IRQ_STATUS.FRAME_DONE";
      endcase
    end
    if (source == SOURCE_REPORT) begin
      case (access)
        0: return "read of IRQ_STATUS";
        1: return "read of REPORT_INFO";
        2: return "read of STATUS";
        3: return "read of REPORT_BYTES";
        4: return "read of RING_WRPTR";
        default: return "clear of IRQ_STATUS.FRAME_DONE";
      endcase
    end
    case (access)
      0: return "read of ERROR";
      1: return "read of IRQ_STATUS";
      2: return "read of STATUS";
      3: return "clear of the ERROR bit";
      default: return "clear of IRQ_STATUS.ERROR";
    endcase
  endfunction

  function automatic logic [APB_ADDR_W-1:0] access_addr(int unsigned source, int unsigned access);
    if (source == SOURCE_ABORT_END) begin
      case (access)
        1: return REG_STATUS;
        2: return REG_REPORT_INFO;
        default: return REG_IRQ_STATUS;
      endcase
    end
    if (source == SOURCE_REPORT) begin
      case (access)
        1: return REG_REPORT_INFO;
        2: return REG_STATUS;
        3: return REG_REPORT_BYTES;
        4: return REG_RING_WRPTR;
        default: return REG_IRQ_STATUS;
      endcase
    end
    case (access)
      0, 3: return REG_ERROR;
      2: return REG_STATUS;
      default: return REG_IRQ_STATUS;
    endcase
  endfunction

  function automatic bit access_clears(int unsigned source, int unsigned access);
    return source == SOURCE_REPORT ? access == 5 : access >= 3;
  endfunction

  // the bit that the update sets in the accessed register
  function automatic logic [31:0] access_bit(int unsigned source, int unsigned access);
    logic [31:0] error_bit;
    error_bit = source == SOURCE_READ_ERROR ? ERROR_READ_BUS : ERROR_WRITE_BUS;
    if (source == SOURCE_ABORT_END) begin
      case (access)
        2: return 32'h1;
        4: return IRQ_FRAME_DONE;
        default: return IRQ_ABORT_DONE;
      endcase
    end
    if (source == SOURCE_REPORT) begin
      return access == 1 ? 32'h1 : IRQ_FRAME_DONE;
    end
    case (access)
      0, 3: return error_bit;
      2: return 32'h1 << STATUS_ABORTING_BIT;
      default: return IRQ_ERROR;
    endcase
  endfunction

  // a push whose register writes must all be accepted
  task automatic checked_push(input logic [31:0] luma, input logic [31:0] chroma,
                              input int unsigned width, input int unsigned height,
                              input logic [31:0] slice_mbs, input logic [31:0] qp);
    port_check(1'b1, REG_LUMA_ADDR, luma, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CHROMA_ADDR, chroma, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_LUMA_STRIDE, width, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CHROMA_STRIDE, width, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_SIZE, (height << 16) | width, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_SLICE_MBS, slice_mbs, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_QP, qp, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_TARGET_BITS, '0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_BYTE_CAP, '0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_OPTIONS, '0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_JOB_PUSH, '0, 4'hf, 1'b0, '0);
  endtask

  task automatic poll_register(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] mask,
                               input string what, output logic [31:0] data);
    longint unsigned since;
    since = cycle;
    do begin
      port_read(addr, data);
      if (cycle - since > TRIAL_LIMIT) begin
        fail($sformatf("%s not seen in %0d cycles", what, TRIAL_LIMIT));
        return;
      end
    end while ((data & mask) == 0);
  endtask

  // one transfer placed at offset + delay edges after the edge at which the gate opens, where
  // delay is the update's latency found by the first trial of its source
  task automatic collision_trial(input int unsigned source, input int unsigned access,
                                 input int offset, inout int delay, input bit calibrate);
    apb_result_t            result;
    logic            [31:0] data;
    logic            [31:0] bits;
    logic            [31:0] final_bytes;
    logic            [31:0] final_wrptr;
    logic            [31:0] final_offset;
    longint unsigned        since;
    longint unsigned        update;
    longint unsigned        done;
    longint unsigned        opened;
    longint unsigned        rises        [$];
    int                     setup_wait;
    int                     open_wait;
    int                     k;
    bit                     visible;
    bit                     expected;
    string                  what;

    // ring restarted, one cause enabled, everything cleared
    trial_source = source;
    program_ring(ring_base, ring_size);
    port_check(1'b1, REG_IRQ_ENABLE,
               source == SOURCE_REPORT ? IRQ_FRAME_DONE :
               source == SOURCE_ABORT_END ? IRQ_ABORT_DONE : IRQ_ERROR,
               4'hf, 1'b0, '0);
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_ERROR, '1, 4'hf, 1'b0, '0);
    if (source == SOURCE_READ_ERROR) begin
      read_open <= 1'b0;

      // the first beat alone, because every later error response would set ERROR again
      u_source.set_error_range(TRIAL_LUMA, TRIAL_LUMA + RD_DATA_W / 8, AXI_RESP_SLVERR);
    end else begin
      response_trial_open <= 1'b0;
      if (source == SOURCE_WRITE_ERROR) begin
        u_ring.error_resp = AXI_RESP_SLVERR;
        u_ring.inject_error(1, 1);
      end
    end
    trial_rises.delete();
    trial_handshakes.delete();
    trial_active = 1'b1;
    checked_push(TRIAL_LUMA, TRIAL_CHROMA, TRIAL_SIDE, TRIAL_SIDE, 32'd1, QP_RESET);

    // the cause waits behind the closed gate
    since = cycle;
    forever begin
      @(posedge clk);
      if (source == SOURCE_READ_ERROR && source_rvalid) break;
      if (source == SOURCE_WRITE_ERROR && ring_bvalid) break;
      if (source >= SOURCE_REPORT && ring_bvalid && !awvalid && !wvalid
          && u_write_watch.addresses == u_write_watch.data_bursts
          && u_write_watch.cycle - u_write_watch.last_activity > TRIAL_QUIET) begin
        break;
      end
      if (cycle - since > TRIAL_LIMIT) begin
        fail($sformatf(
             "trial of %s: cause not ready in %0d cycles", SOURCE_NAME[source], TRIAL_LIMIT));
        break;
      end
    end

    // the abort then waits for the held responses alone
    if (source == SOURCE_ABORT_END) begin
      port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
      repeat (TRIAL_FLUSH) @(posedge clk);
      port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, 32'h3010, 32'h3770);
    end

    // gate open after open_wait edges, transfer set up after setup_wait edges
    if (calibrate) begin
      open_wait  = 0;
      setup_wait = TRIAL_CALIBRATION;
    end else begin
      open_wait  = 1 - delay - offset > 0 ? 1 - delay - offset : 0;
      setup_wait = open_wait + delay + offset - 1;
    end
    fork
      begin
        repeat (open_wait) @(posedge clk);
        if (source == SOURCE_READ_ERROR) read_open <= 1'b1;
        else response_trial_open <= 1'b1;
      end
      begin
        repeat (setup_wait) @(posedge clk);
        apb.transfer(access_clears(source, access), access_addr(source, access), access_bit(
                     source, access), 4'hf, result);
      end
    join
    since = cycle;
    while (trial_rises.size() == 0 && cycle - since < TRIAL_SETTLE) @(posedge clk);
    repeat (4) @(posedge clk);
    done   = trial_done_edge;
    opened = trial_open_edge;
    rises  = trial_rises;

    // outcome of a clear, read back
    bits   = access_bit(source, access);
    if (access_clears(source, access)) begin
      port_read(access_addr(source, access), data);
      visible = (data & bits) != 0;
    end else begin
      data    = result.data;
      visible = (data & bits) != 0;
    end

    // the report and the end of the abort
    if (source == SOURCE_ABORT_END) begin
      poll_register(REG_REPORT_INFO, 32'h1, "report of the abort", data);
      if (data[0] != 1'b1 || data[10:8] != FRAME_ABORTED) begin
        fail($sformatf("REPORT_INFO %04h after the abort", data[15:0]));
      end
      if (access == 1) begin
        visible = (result.data & 32'h1770) == 32'h0100;
        if (!visible && (result.data & 32'h1770) != 32'h1010) begin
          fail($sformatf("STATUS %04h next to the end of an abort", result.data[15:0]));
        end
      end
    end else if (source == SOURCE_REPORT) begin
      poll_register(REG_REPORT_INFO, 32'h1, "report", data);
      if (data[10:8] != FRAME_COMPLETE) begin
        fail($sformatf("trial frame reports status %0d", data[10:8]));
      end
      port_read(REG_REPORT_OFFSET, final_offset);
      port_read(REG_REPORT_BYTES, final_bytes);
      port_read(REG_RING_WRPTR, final_wrptr);
      if (final_wrptr != final_offset + final_bytes) begin
        fail($sformatf(
             "RING_WRPTR %0d after a frame of %0d bytes at offset %0d",
             final_wrptr,
             final_bytes,
             final_offset
             ));
      end
      if (access == 2) begin
        visible = (result.data & 32'h770) == 32'h100;
        if (!visible && (result.data & 32'h770) != 32'h010) begin
          fail($sformatf("STATUS %04h next to a report", result.data[15:0]));
        end
      end else if (access == 3) begin
        visible = result.data == final_bytes;
        if (!visible && result.data != 0) begin
          fail($sformatf("REPORT_BYTES %0d next to a report of %0d", result.data, final_bytes));
        end
      end else if (access == 4) begin
        visible = result.data == final_wrptr;
        if (result.data > final_wrptr) begin
          fail($sformatf("RING_WRPTR %0d beyond the frame end %0d", result.data, final_wrptr));
        end
      end
    end else begin
      poll_register(REG_IRQ_STATUS, IRQ_ABORT_DONE, "end of the abort", data);
      port_read(REG_REPORT_INFO, data);
      if (data[0] != 1'b1 || data[10:8] != (source == SOURCE_READ_ERROR ? FRAME_READ_ERROR
                                                                        : FRAME_WRITE_ERROR)) begin
        fail($sformatf("REPORT_INFO %04h after %s", data[15:0], SOURCE_NAME[source]));
      end
    end
    port_check(1'b1, REG_REPORT_POP, '0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_ERROR, '1, 4'hf, 1'b0, '0);
    u_source.clear_error_range();
    u_ring.inject_error(0, 0);
    read_open           <= 1'b1;
    response_trial_open <= 1'b1;
    trial_active = 1'b0;

    // o_irq rises two edges after the one that records the cause
    what         = $sformatf("%s against %s", access_name(source, access), SOURCE_NAME[source]);
    if (rises.size() == 0) begin
      if (access_clears(source, access) && !visible) begin
        fail($sformatf("%s: the cause was lost, o_irq never rose and the bit is 0", what));
      end else begin
        fail($sformatf("%s: o_irq did not rise", what));
      end
      return;
    end
    update = rises[0] - 2;
    k      = int'(longint'(done) - longint'(update));
    if (calibrate) begin
      delay = int'(longint'(update) - longint'(opened));
    end

    // a read sees the update only from the next transfer on, a clear at the update's edge loses
    if (access_clears(source, access)) begin
      expected = k <= 0;
    end else begin
      expected = k > 0;
    end
    if (source == SOURCE_REPORT && access == 4 && k <= 0) begin
      expected = visible;
    end
    trial_count[source][access]++;
    trial_hit[source][access] |= k == 0;
    $display(
        "collision: %s, transfer ends %0d edges after the update (gate to update %0d, %0d handshakes), bit %0d, expected %0d",
        what, k, longint'(update) - longint'(opened), trial_handshakes.size(), visible, expected);
    if (visible != expected) begin
      fail($sformatf(
           "%s ending %0d edges after the update: bit %0d, expected %0d", what, k, visible, expected
           ));
    end
  endtask

  task automatic check_collisions();
    int          delay;
    logic [31:0] unused;
    case_name             = "collisions";
    unmodelled_jobs       = 1'b1;
    apb.idle_min          = 0;
    apb.idle_max          = 0;
    u_source.latency_min  = 16;
    u_source.latency_max  = 16;
    u_source.ar_stall_pct = 0;
    u_source.r_stall_pct  = 0;
    u_ring.aw_stall       = 0;
    u_ring.w_stall        = 0;
    u_ring.b_stall        = 0;
    u_ring.b_latency_min  = 0;
    u_ring.b_latency      = 2;
    for (int unsigned y = 0; y < TRIAL_SIDE; y++) begin
      for (int unsigned x = 0; x < TRIAL_SIDE; x++) begin
        u_source.write_byte(TRIAL_LUMA + y * TRIAL_SIDE + x, 8'd128);
        if (y < TRIAL_SIDE / 2) u_source.write_byte(TRIAL_CHROMA + y * TRIAL_SIDE + x, 8'd128);
      end
    end

    // the end of an idle abort is recorded at the second edge after the CTRL write
    port_check(1'b1, REG_IRQ_ENABLE, '0, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, IRQ_ABORT_DONE);
    port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, IRQ_ABORT_DONE);
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);

    for (int unsigned source = 0; source < SOURCES; source++) begin
      delay = 0;
      collision_trial(source, 1, 0, delay, 1'b1);
      $display("collision: %s recorded %0d edges after its gate opens", SOURCE_NAME[source], delay);
      for (int unsigned access = 0; access < trial_accesses(source); access ++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          collision_trial(source, access, offset, delay, 1'b0);
        end
        for (int retry = 0; retry < 3 && !trial_hit[source][access]; retry++) begin
          collision_trial(source, access, 0, delay, 1'b0);
        end
        if (!trial_hit[source][access]) begin
          fail($sformatf(
               "%s never ended at the edge of %s in %0d trials",
               access_name(
                   source, access
               ),
               SOURCE_NAME[source],
               trial_count[source][access]
               ));
        end
      end
    end
    apb.idle_max    = 2;
    unmodelled_jobs = 1'b0;
    set_bus_defaults();
  endtask

  // register transfers that a reset leaves on the bus, whose requester holds the access phase
  // until o_pready as AMBA APB requires
  localparam int unsigned CROSS_LIMIT = 16;
  localparam int unsigned CROSS_RESET_CYCLES = 3;
  localparam int unsigned OTHER_ACCESS_CYCLES = 3;

  function automatic string port_name(bit write);
    if (write) begin
      return "write";
    end
    return "read";
  endfunction

  function automatic bit in_reset(int k, int reset_first);
    return k >= reset_first && k < reset_first + int'(CROSS_RESET_CYCLES);
  endfunction

  // Cycles are counted from the first of the task. The reset is low from cycle reset_first for
  // three cycles, and the access phase follows the setup phase in cycle setup. A transfer whose
  // setup phase the block saw completes after waits wait states with expected as read data.
  task automatic cross_reset(input bit write, input logic [APB_ADDR_W-1:0] addr,
                             input logic [31:0] wdata, input int setup, input int reset_first,
                             input int waits, input logic [31:0] expected);
    int           access;
    int           ready;
    bit           seen;
    logic  [31:0] data;
    logic         error;
    string        what;

    // first access cycle after the reset, unless the reset ends before the setup phase
    seen   = reset_first + int'(CROSS_RESET_CYCLES) <= setup;
    access = setup + 1;
    if (access < reset_first + int'(CROSS_RESET_CYCLES)) access = reset_first + CROSS_RESET_CYCLES;
    what = $sformatf(
        "%s of 0x%03h set up in cycle %0d, reset in cycles %0d to %0d",
        port_name(
            write
        ),
        addr,
        setup,
        reset_first,
        reset_first + CROSS_RESET_CYCLES - 1
    );

    ready = -1;
    data = '0;
    error = 1'b0;
    @(negedge clk);
    models_hold   = 1'b1;
    reset_request = in_reset(0, reset_first);
    for (int k = 0; k <= access + int'(CROSS_LIMIT) && ready < 0; k++) begin
      @(posedge clk);
      apb_if.psel    <= k >= setup;
      apb_if.penable <= k > setup;
      apb_if.pwrite  <= write;
      apb_if.paddr   <= addr;
      apb_if.pwdata  <= wdata;
      apb_if.pstrb   <= write ? 4'hf : 4'h0;
      apb_if.pprot   <= '0;
      @(negedge clk);
      if (k > setup && apb_if.pready) begin
        ready = k;
        data  = apb_if.prdata;
        error = apb_if.pslverr;
      end
      reset_request = in_reset(k + 1, reset_first);
    end
    @(posedge clk);
    apb.release_bus();
    models_hold = 1'b0;

    if (ready < 0) begin
      fail($sformatf("%s: no o_pready in %0d cycles from cycle %0d", what, CROSS_LIMIT, access));
    end else if (seen && (ready != access + waits || error || data != expected)) begin
      fail($sformatf(
           "%s: o_pready in cycle %0d with PSLVERR %0d and data %08h, expected cycle %0d, 0, %08h",
           what,
           ready,
           error,
           data,
           access + waits,
           expected
           ));
    end else if (!seen && (ready != access + 1 || !error || data != '0)) begin
      fail($sformatf(
           "%s: o_pready in cycle %0d with PSLVERR %0d and data %08h, expected refused in cycle %0d",
           what,
           ready,
           error,
           data,
           access + 1
           ));
    end else begin
      $display("%s: %s, o_pready in cycle %0d with PSLVERR %0d", case_name, what, ready, error);
    end
  endtask

  // registers as reset, and a read and a write that work as usual
  task automatic after_cross(input logic [31:0] enable);
    port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_IRQ_ENABLE, '0, 4'h0, 1'b0, enable);
    port_check(1'b0, REG_ID, '0, 4'h0, 1'b0, ID_VALUE);
    port_check(1'b1, REG_IRQ_ENABLE, IRQ_ERROR | IRQ_ABORT_DONE, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_IRQ_ENABLE, '0, 4'h0, 1'b0, IRQ_ERROR | IRQ_ABORT_DONE);
    port_check(1'b1, REG_IRQ_ENABLE, '0, 4'hf, 1'b0, '0);
  endtask

  // the access phase of a write to another completer, with this block's address on the bus
  task automatic other_access(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata);
    for (int k = 0; k <= int'(OTHER_ACCESS_CYCLES); k++) begin
      apb_if.psel    <= 1'b0;
      apb_if.penable <= k != 0;
      apb_if.pwrite  <= 1'b1;
      apb_if.paddr   <= addr;
      apb_if.pwdata  <= wdata;
      apb_if.pstrb   <= 4'hf;
      @(negedge clk);
      if (apb_if.pready || apb_if.pslverr) begin
        fail($sformatf("o_pready or o_pslverr with PSEL low and PENABLE %0d", k != 0));
      end
      @(posedge clk);
    end
    apb.release_bus();
  endtask

  task automatic check_reset_transfers();
    apb.idle_max = 0;

    // setup before the reset, access phase through it and held after it
    cross_reset(1'b0, REG_ID, '0, 0, 1, 0, '0);
    after_cross('0);
    cross_reset(1'b1, REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ERROR, 0, 1, 0, '0);
    after_cross('0);

    // reset in the wait states of a push, whose refusal must set no ERROR bit
    cross_reset(1'b1, REG_JOB_PUSH, '0, 0, 3, PUSH_WAIT_STATES, '0);
    after_cross('0);

    // setup phase in the last cycle of the reset
    cross_reset(1'b0, REG_ID, '0, 2, 0, 0, '0);
    after_cross('0);
    cross_reset(1'b1, REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ERROR, 2, 0, 0, '0);
    after_cross('0);

    // setup phase in the first cycle out of reset
    cross_reset(1'b0, REG_ID, '0, 3, 0, 0, ID_VALUE);
    after_cross('0);
    cross_reset(1'b1, REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ERROR, 3, 0, 0, '0);
    after_cross(IRQ_FRAME_DONE | IRQ_ERROR);

    // another completer's transfer changes nothing here
    other_access(REG_IRQ_ENABLE, IRQ_FRAME_DONE);
    port_check(1'b0, REG_IRQ_ENABLE, '0, 4'h0, 1'b0, '0);
    other_access(REG_CTRL, 32'h1);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, '0);
    port_check(1'b0, REG_IRQ_STATUS, '0, 4'h0, 1'b0, '0);

    // host state as after any reset
    apb.idle_max  = 2;
    models_hold   = 1'b1;
    reset_request = 1'b1;
    reset_hit     = 1'b1;
    after_reset();
    models_hold = 1'b0;
  endtask

  // bus error responses that meet an abort, by the host or by the first error of the frame
  localparam logic [31:0] ERROR_LUMA = 32'h3400_0000;
  localparam logic [31:0] ERROR_CHROMA = 32'h3480_0000;
  localparam int unsigned ERROR_WIDTH = 64;
  localparam int unsigned ERROR_HEIGHT = 32;
  localparam int unsigned ERROR_SETTLE = 500;
  localparam int unsigned ERROR_LIMIT = 50_000;
  localparam int unsigned ERROR_BURSTS = 1000;
  localparam logic [31:0] ERROR_QP = 32'h0033_000C;


  function automatic longint unsigned bursts_held(bit write);
    return write ? write_outstanding : longint'(u_source.outstanding());
  endfunction

  function automatic longint unsigned responses_taken(bit write);
    return write ? responded_count : u_source.beats_returned;
  endfunction

  // bursts on one port once their count has not changed for ERROR_SETTLE cycles
  task automatic settle_held(input bit write, output longint unsigned held);
    longint unsigned since;
    longint unsigned start;
    held  = 0;
    since = cycle;
    start = cycle;
    while ((held == 0 || cycle - since < ERROR_SETTLE) && cycle - start < ERROR_LIMIT) begin
      @(posedge clk);
      if (bursts_held(write) != held) begin
        held  = bursts_held(write);
        since = cycle;
      end
    end
  endtask

  // the gate opens in a cycle in which a response waits behind it, and closes at the next edge
  task automatic release_one(input bit write);
    longint unsigned taken;
    longint unsigned start;
    taken = responses_taken(write);
    start = cycle;
    while (responses_taken(
        write
    ) == taken && cycle - start < ERROR_LIMIT) begin
      @(negedge clk);
      if (responses_taken(write) == taken && (write ? ring_bvalid : source_rvalid)) begin
        if (write) response_trial_open = 1'b1;
        else read_open = 1'b1;
        @(posedge clk);
        if (write) response_trial_open <= 1'b0;
        else read_open <= 1'b0;
      end
    end
    @(posedge clk);
  endtask

  task automatic error_trial(input bit write, input bit host_abort);
    logic            [31:0] error_bit;
    logic            [31:0] status;
    logic            [31:0] wrptr;
    logic            [31:0] data;
    longint unsigned        held;
    string                  what;
    error_bit = write ? ERROR_WRITE_BUS : ERROR_READ_BUS;
    status    = host_abort ? FRAME_ABORTED : write ? FRAME_WRITE_ERROR : FRAME_READ_ERROR;
    what      = $sformatf("%s error responses", port_name(write));
    if (host_abort) begin
      what = {what, " during an abort by CTRL"};
    end else begin
      what = {what, " after the first of a frame"};
    end

    // every response of the job is an error and waits at the closed gate
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_ERROR, '1, 4'hf, 1'b0, '0);
    if (write) begin
      response_trial_open <= 1'b0;
      u_ring.error_resp = AXI_RESP_SLVERR;
      u_ring.inject_error(1, ERROR_BURSTS);
    end else begin
      read_open <= 1'b0;
      u_source.set_error_range(ERROR_LUMA, ERROR_CHROMA + ERROR_WIDTH * ERROR_HEIGHT / 2,
                               AXI_RESP_SLVERR);
    end
    checked_push(ERROR_LUMA, ERROR_CHROMA, ERROR_WIDTH, ERROR_HEIGHT, 32'd8, ERROR_QP);
    settle_held(write, held);
    $display("%s: %s, %0d bursts held", case_name, what, held);
    if (held < 2) begin
      fail($sformatf("%s: %0d bursts held, at least 2 needed", what, held));
    end

    // the abort, which must wait for the held responses
    if (host_abort) begin
      port_check(1'b1, REG_CTRL, 32'h1, 4'hf, 1'b0, '0);
    end else begin
      release_one(write);
    end
    repeat (ERROR_SETTLE) @(posedge clk);
    port_read(REG_STATUS, data);
    if (!data[STATUS_ABORTING_BIT]) begin
      fail($sformatf(
           "%s: STATUS %04h with %0d bursts held, expected ABORTING",
           what,
           data[15:0],
           bursts_held(
               write
           )
           ));
    end

    // the record of the first error cleared
    if (!host_abort) begin
      port_check(1'b0, REG_ERROR, '0, 4'h0, 1'b0, error_bit);
      port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
      port_check(1'b1, REG_ERROR, '1, 4'hf, 1'b0, '0);
    end

    // the other responses arrive during the abort
    if (write) response_trial_open <= 1'b1;
    else read_open <= 1'b1;
    poll_register(REG_IRQ_STATUS, IRQ_ABORT_DONE, "end of the abort", data);
    port_read(REG_ERROR, data);
    if (data != error_bit) begin
      fail($sformatf("%s: ERROR %02h after the abort, expected %02h", what, data, error_bit));
    end
    port_read(REG_IRQ_STATUS, data);
    if (data != (IRQ_FRAME_DONE | IRQ_ERROR | IRQ_ABORT_DONE)) begin
      fail($sformatf("%s: IRQ_STATUS %0h after the abort, expected 7", what, data));
    end
    port_read(REG_REPORT_INFO, data);
    if (data[0] != 1'b1 || data[10:8] != status[2:0]) begin
      fail($sformatf("%s: REPORT_INFO %04h, expected status %0d", what, data[15:0], status));
    end
    port_read(REG_RING_WRPTR, wrptr);
    port_check(1'b0, REG_REPORT_OFFSET, '0, 4'h0, 1'b0, wrptr);
    port_check(1'b0, REG_REPORT_BYTES, '0, 4'h0, 1'b0, '0);
    port_check(1'b1, REG_REPORT_POP, '0, 4'hf, 1'b0, '0);
    port_check(1'b0, REG_STATUS, '0, 4'h0, 1'b0, '0);

    u_source.clear_error_range();
    u_ring.inject_error(0, 0);
    port_check(1'b1, REG_IRQ_STATUS, '1, 4'hf, 1'b0, '0);
    port_check(1'b1, REG_ERROR, '1, 4'hf, 1'b0, '0);
  endtask

  task automatic check_abort_errors();
    unmodelled_jobs = 1'b1;
    apb.idle_max    = 0;
    u_source.load_nv12_pattern(11, ERROR_WIDTH, ERROR_HEIGHT, ERROR_LUMA, ERROR_WIDTH, ERROR_CHROMA,
                               ERROR_WIDTH);
    error_trial(1'b0, 1'b1);
    error_trial(1'b1, 1'b1);
    error_trial(1'b0, 1'b0);
    error_trial(1'b1, 1'b0);
    unmodelled_jobs = 1'b0;

    apb.idle_max    = 2;
    models_hold     = 1'b1;
    reset_request   = 1'b1;
    reset_hit       = 1'b1;
    after_reset();
    models_hold = 1'b0;
  endtask

  // command list written by the prepare step
  task automatic load_job(string line);
    host_job_t job;
    int        count;
    string     keyword;
    int        accept;
    int        full_push;
    int        flags;
    count = $sscanf(
        line,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s",
        keyword,
        job.index,
        accept,
        job.width,
        job.height,
        job.mbs,
        job.qp,
        job.luma_addr,
        job.chroma_addr,
        job.luma_stride,
        job.chroma_stride,
        job.size,
        job.slice_mbs,
        job.qp_reg,
        job.target_bits,
        job.byte_cap,
        job.options,
        job.bin_count,
        job.bytes,
        full_push,
        flags,
        job.mb_bits,
        job.status,
        job.idr,
        job.name
    );
    if (count != 25) begin
      $fatal(1, "bad job line: %s", line);
    end
    job.accept      = accept != 0;
    job.full_push   = full_push != 0;
    job.alternating = flags[0];
    if (job.index != jobs.size()) begin
      $fatal(1, "job %0d out of order", job.index);
    end
    if (job.accept) begin
      u_source.load_nv12_file(job_file(job.index, ".nv12"), 0, job.width, job.height, job.luma_addr,
                              job.luma_stride, job.chroma_addr, job.chroma_stride);
    end
    jobs.push_back(job);
    pending.push_back(job.index);
    if (job.accept) begin
      next_mb_addr[job.index] = 0;
      load_mb_bits(job.index);
    end
  endtask

  task automatic run_command(string line);
    string           keyword;
    longint unsigned first;
    longint unsigned second;
    int unsigned     values  [12];
    void'($sscanf(line, "%s", keyword));
    case (keyword)
      "ring": begin
        void'($sscanf(line, "%s %d %d", keyword, first, second));
        drain();
        program_ring(addr_t'(first), second);
      end
      "level": begin
        void'($sscanf(line, "%s %d", keyword, first));
        reg_write(REG_LEVEL_IDC, 32'(first));
      end
      "bus": begin
        void'($sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d %d %d %d %d",
            keyword,
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6],
            values[7],
            values[8],
            values[9],
            values[10],
            values[11]
        ));
        u_source.latency_min  = values[0];
        u_source.latency_max  = values[1];
        u_source.ar_stall_pct = values[2];
        u_source.r_stall_pct  = values[3];
        u_ring.aw_stall       = values[4];
        u_ring.w_stall        = values[5];
        u_ring.b_stall        = values[6];
        u_ring.b_latency_min  = values[7];
        u_ring.b_latency      = values[8];
        u_ring.host_pause     = values[9];
        u_ring.host_rate      = values[10];
        u_source.stall_run    = values[11];
        u_ring.stall_run      = values[11];
      end
      "job":   load_job(line);
      "alternate": begin
        host_job_t job;
        void'($sscanf(line, "%s %d", keyword, first));
        job = jobs[first];
        void'($sscanf(
            line,
            "%s %d %d %d %d %d",
            keyword,
            first,
            job.bin_count,
            job.bytes,
            job.mb_bits,
            job.status
        ));
        job.idr           = 1 - job.idr;
        job.variant       = "_alt";
        alternates[first] = job;
        load_mb_bits(int'(first), 1'b1);
      end
      "drain": drain();
      "hold": begin
        void'($sscanf(line, "%s %d", keyword, first));
        u_ring.hold(int'(first));
      end
      "write_stall": begin
        void'($sscanf(line, "%s %d", keyword, first));
        u_ring.stall_writes(int'(first));
      end
      "wait_irq": begin
        longint unsigned since;
        while (pending.size() != 0 && queued.size() < JOB_SLOTS && !reset_hit) begin
          try_push();
        end
        since = cycle;
        while (!irq && cycle - since < IRQ_LIMIT) begin
          @(negedge clk);
        end
        if (!irq) begin
          fail("o_irq did not rise");
        end else begin
          $display("%s: o_irq rose %0d cycles after the push", case_name, cycle - since);
        end
        @(posedge clk);
      end
      "abort": begin
        void'($sscanf(line, "%s %d %d", keyword, first, second));
        do_abort(int'(first), second);
      end
      "reset": begin
        void'($sscanf(line, "%s %d %d", keyword, first, second));
        do_reset(int'(first), second);
      end
      "read_error": begin
        void'($sscanf(line, "%s %d %d %d", keyword, first, second, values[0]));
        u_source.set_error_range(addr_t'(first), addr_t'(second), 2'(values[0]));
        if (2'(values[0]) != AXI_RESP_EXOKAY) begin
          read_error_armed    = 1'b1;
          read_error_reported = 1'b0;
        end
      end
      "write_error": begin
        void'($sscanf(line, "%s %d", keyword, values[0]));
        u_ring.error_resp = 2'(values[0]);
        u_ring.inject_error(1, 1);
        if (2'(values[0]) != AXI_RESP_EXOKAY) begin
          write_error_armed    = 1'b1;
          write_error_reported = 1'b0;
        end
      end
      "ports": check_ports();
      "clk_force": begin
        void'($sscanf(line, "%s %d", keyword, first));
        reg_write(REG_CLK_FORCE, 32'(first));
      end
      "first_access": begin
        void'($sscanf(line, "%s %d", keyword, first));
        first_access_exact = first != 0;
      end

      // the gate closes in a cycle without ARVALID, so that no address is withdrawn
      "arready": begin
        void'($sscanf(line, "%s %d", keyword, first));
        if (first == 0) begin
          do @(negedge clk); while (arvalid);
          read_address_open = 1'b0;
          @(posedge clk);
        end else begin
          read_address_open <= 1'b1;
        end
      end
      "reset_transfer": check_reset_transfers();
      "abort_errors": check_abort_errors();
      "clear_errors": begin
        drain();
        quiet_check("the bus error");
        u_source.clear_error_range();
        u_ring.inject_error(0, 0);
        read_error_armed  = 1'b0;
        write_error_armed = 1'b0;
      end
      default: $fatal(1, "unknown command: %s", line);
    endcase
    if (reset_hit) begin
      after_reset();
      quiet_check("the reset");
    end
  endtask

  // power check once everything has drained
  task automatic quiet_check(string after);
    logic            [31:0] status;
    longint unsigned        since;
    since = cycle;
    forever begin
      reg_read(REG_STATUS, status);
      if (!status[STATUS_BUSY_BIT]) begin
        break;
      end
      if (cycle - since > STALL_LIMIT) begin
        fail($sformatf("STATUS.BUSY still set, STATUS %04h", status[15:0]));
        return;
      end
      wait_cycles(16);
    end
    apb.release_bus();
    u_meter.quiet(QUIET_CYCLES);
    $display("%s: %0d quiet cycles after %s", case_name, QUIET_CYCLES, after);
  endtask

  task automatic run_case(string name);
    int    fd;
    string line;
    case_name = name;
    case_dir  = {build_dir, "/", name};
    fd        = $fopen({case_dir, "/commands.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "no command list in %s", case_dir);
    end
    jobs.delete();
    alternates.delete();
    pending.delete();
    case_results.delete();
    clear_mb_bits();
    clear_hold();
    read_error_armed  = 1'b0;
    write_error_armed = 1'b0;
    u_source.clear_memory();
    u_source.clear_error_range();
    u_ring.inject_error(0, 0);
    set_bus_defaults();
    first_access_exact = 1'b0;

    // every case starts from reset
    reset_request      = 1'b1;
    reset_hit          = 1'b1;
    after_reset();

    while ($fgets(
        line, fd
    ) > 0) begin
      run_command(line);
    end
    $fclose(fd);
    drain();
    quiet_check("the queue drained");
    report_hold();
    print_results(name, case_results);
    foreach (case_results[i]) begin
      results.push_back(case_results[i]);
    end
  endtask

  // fill of the coder's output hold and bytes per item at its output (see Variants and cases)
  int unsigned hold_most = 0;
  longint      coder_items = 0;
  longint      coder_bytes = 0;

  always @(posedge clk) begin
    if (u_dut.u_cabac.o_out_valid && u_dut.u_cabac.i_out_ready
        && u_dut.u_cabac.o_out_item.kind == OUT_DATA) begin
      coder_items++;
      coder_bytes += longint'(u_dut.u_cabac.o_out_item.count);
    end
  end

  task automatic clear_hold();
    u_dut.u_cabac.u_hold.u_hold_cover.most_used = 0;
    coder_items                                 = 0;
    coder_bytes                                 = 0;
  endtask

  task automatic report_hold();
    int unsigned most = u_dut.u_cabac.u_hold.u_hold_cover.most_used;
    $display(
        "%s: at most %0d words in the output hold of alr_cabac, full %0d times committed and %0d times with words not committed, %0d data items of %0d bytes at its output",
        case_name, most, u_dut.u_cabac.u_hold.u_hold_cover.full_committed_count,
        u_dut.u_cabac.u_hold.u_hold_cover.full_open_count, coder_items, coder_bytes);
    if (most > hold_most) hold_most = most;
  endtask

  function automatic void set_bus_defaults();
    u_source.latency_min  = 1;
    u_source.latency_max  = 300;
    u_source.ar_stall_pct = 20;
    u_source.r_stall_pct  = 10;
    u_ring.aw_stall       = 20;
    u_ring.w_stall        = 20;
    u_ring.b_stall        = 20;
    u_ring.b_latency_min  = 0;
    u_ring.b_latency      = 40;
    u_ring.host_pause     = 30;
    u_ring.host_rate      = 16;
    u_source.stall_run    = 1;
    u_ring.stall_run      = 1;
  endfunction

  // measurements
  function automatic string verdict(bit met);
    return met ? "met" : "missed";
  endfunction

  function automatic void print_results(string title, result_t rows[$]);
    $display("");
    $display("%s: throughput", title);
    $display("%-20s %3s %5s %6s %8s %8s %6s %8s %8s %8s %8s %8s %8s %8s %8s %8s %8s  %s", "frame",
             "qp", "mbs", "width", "loop avg", "loop max", "at mb", "slotwait", "empty", "e2e/mb",
             "bins/mb", "bins/cyc", "bins/clk", "nalstall", "sestarve", "fd en/mb", "rec en/mb",
             "bound");
    foreach (rows[i]) begin
      string bound;
      bound = rows[i].entropy_bound ? "entropy" : "pixel";
      if (rows[i].width <= DEPENDENCY_BOUND_WIDTH) begin
        bound = {bound, ", dependency chain (narrow)"};
      end else if (rows[i].width < READ_BOUND_WIDTH) begin
        bound = {bound, ", read port (narrow)"};
      end
      $display(
          "%-20s %3d %5d %6d %8.1f %8.0f %6d %8.0f %8.0f %8.1f %8.1f %8.2f %8.2f %8.0f %8.0f %8.1f %8.1f  %s",
          rows[i].label, rows[i].qp, rows[i].mbs, rows[i].width, rows[i].loop_average,
          rows[i].loop_max, rows[i].loop_max_mb, rows[i].slot_wait, rows[i].loop_empty,
          rows[i].end_to_end, rows[i].bins_per_mb, rows[i].bins_per_cycle,
          rows[i].bins_per_clocked, rows[i].output_stall, rows[i].input_starve,
          rows[i].loop_enabled[0] / rows[i].mbs, rows[i].loop_enabled[1] / rows[i].mbs, bound);
    end
    print_end_to_end(title, rows);
    print_duty(title, rows);
  endfunction

  // frame intervals as the ports see them, not a target
  function automatic void print_end_to_end(string title, result_t rows[$]);
    real         window_total;
    real         bin_total;
    real         mb_total;
    int unsigned slow;
    window_total = 0.0;
    bin_total    = 0.0;
    mb_total     = 0.0;
    slow         = 0;
    foreach (rows[i]) begin
      window_total += rows[i].window;
      bin_total += rows[i].bins_per_mb * rows[i].mbs;
      mb_total += real'(rows[i].mbs);
      slow += int'(rows[i].end_to_end > LOOP_AVERAGE_TARGET);
    end
    if (rows.size() == 0) begin
      return;
    end
    $display(
        "%s: end to end over %0d frames: %0.1f cycles and %0.1f bins per macroblock, %0d frames above %0.0f cycles per macroblock",
        title, rows.size(), window_total / mb_total, bin_total / mb_total, slow,
        LOOP_AVERAGE_TARGET);
  endfunction

  function automatic void print_duty(string title, result_t rows[$]);
    string gates;
    $display("%s: enable duty per qp, over the frame interval (over the encode time)", title);
    $display("%3s %6s %16s %16s %16s %16s", "qp", "frames", "cd", "fd", "rec", "cabac");
    for (int qp = 0; qp <= QP_MAX; qp++) begin
      real         enabled  [DUTY_UNITS];
      real         interval;
      real         window;
      int unsigned frames;
      string       text;
      frames   = 0;
      interval = 0.0;
      window   = 0.0;
      foreach (enabled[d]) enabled[d] = 0.0;
      foreach (rows[i]) begin
        if (rows[i].qp == qp) begin
          frames++;
          interval += rows[i].interval;
          window += rows[i].window;
          foreach (enabled[d]) enabled[d] += rows[i].enabled[d];
        end
      end
      if (frames == 0) begin
        continue;
      end
      text = $sformatf("%3d %6d", qp, frames);
      foreach (enabled[d]) begin
        text = {
          text,
          $sformatf(
              "  %5.1f%% (%5.1f%%)", 100.0 * enabled[d] / interval, 100.0 * enabled[d] / window
          )
        };
      end
      $display("%s", text);
    end

    // every gate of alr_top over the whole run, not a target
    gates = "gate duty since reset:";
    for (int u = 0; u < UNIT_COUNT; u++) begin
      gates = {
        gates,
        $sformatf(
            " %s %0.1f%%",
            GATE_NAME[u],
            u_meter.cycle ? 100.0 * u_meter.enabled_total[u] / u_meter.cycle : 0.0
        )
      };
    end
    $display("%s", gates);
  endfunction

  // every variant prints the verdicts, and only the one that measures them fails on a miss
  function automatic void target(string key, string figure, string limit, string text, bit met);
    $display("TARGET %s %s %s %s  %s", key, verdict(met), figure, limit, text);
    targets_missed += int'(!met);
  endfunction

  // each target is taken over all frames it applies to, weighted by macroblocks or cycles
  function automatic void check_targets(result_t rows[$]);
    real   loop_cycles;
    real   intervals;
    real   loop_max;
    real   coded_bins;
    real   coder_cycles;
    real   enabled         [DUTY_UNITS];
    real   frame_cycles;
    real   duty_mbs;
    real   loop_enabled    [         2];
    real   mixed_cycles;
    real   mixed_intervals;
    string key;
    string limit;
    string text;
    loop_cycles     = 0.0;
    intervals       = 0.0;
    loop_max        = 0.0;
    coded_bins      = 0.0;
    coder_cycles    = 0.0;
    frame_cycles    = 0.0;
    duty_mbs        = 0.0;
    mixed_cycles    = 0.0;
    mixed_intervals = 0.0;
    foreach (enabled[d]) enabled[d] = 0.0;
    loop_enabled = '{default: 0.0};
    foreach (rows[i]) begin
      if (rows[i].width >= READ_BOUND_WIDTH) begin
        loop_cycles += rows[i].loop_cycles;
        intervals += rows[i].intervals;
        loop_max = rows[i].loop_max > loop_max ? rows[i].loop_max : loop_max;
      end
      if (rows[i].width >= READ_BOUND_WIDTH && rows[i].alternating) begin
        mixed_cycles += rows[i].loop_cycles;
        mixed_intervals += rows[i].intervals;
      end
      if (rows[i].qp == BINS_QP) begin
        coded_bins += rows[i].coded_bins;
        coder_cycles += rows[i].coder_cycles;
      end
      if (rows[i].qp == DUTY_QP) begin
        frame_cycles += rows[i].interval;
        duty_mbs += real'(rows[i].mbs);
        foreach (enabled[d]) enabled[d] += rows[i].enabled[d];
        foreach (loop_enabled[d]) loop_enabled[d] += rows[i].loop_enabled[d];
      end
    end

    // loop time
    limit = $sformatf("%0.0f", LOOP_AVERAGE_TARGET);
    text  = "loop average, cycles per macroblock, at most";
    if (intervals == 0.0) begin
      target("loop_average", "none", limit, {text, ", not measured"}, 1'b0);
    end else begin
      target("loop_average", $sformatf("%0.1f", loop_cycles / intervals), limit, text,
             loop_cycles / intervals <= LOOP_AVERAGE_TARGET);
    end
    limit = $sformatf("%0.0f", LOOP_MAX_TARGET);
    text  = "loop maximum, cycles, at most";
    if (intervals == 0.0) begin
      target("loop_max", "none", limit, {text, ", not measured"}, 1'b0);
    end else begin
      target("loop_max", $sformatf("%0.0f", loop_max), limit, text, loop_max <= LOOP_MAX_TARGET);
    end
    limit = $sformatf("%0.0f", LOOP_AVERAGE_TARGET);
    text  = "loop average of frames alternating intra 16x16 and intra 8x8, at most";
    if (mixed_intervals == 0.0) begin
      target("alternating", "none", limit, {text, ", not measured"}, 1'b0);
    end else begin
      target("alternating", $sformatf("%0.1f", mixed_cycles / mixed_intervals), limit, text,
             mixed_cycles / mixed_intervals <= LOOP_AVERAGE_TARGET);
    end

    // coder rate
    key   = $sformatf("bins_qp%0d", BINS_QP);
    limit = $sformatf("%0.0f", BINS_PER_CYCLE_TARGET);
    text  = $sformatf("bins per cycle at qp %0d, at least", BINS_QP);
    if (coder_cycles == 0.0) begin
      target(key, "none", limit, {text, ", not measured"}, 1'b0);
    end else begin
      target(key, $sformatf("%0.2f", coded_bins / coder_cycles), limit, text,
             coded_bins / coder_cycles >= BINS_PER_CYCLE_TARGET);
    end

    // enable duty
    limit = $sformatf("%0.0f%%", 100.0 * DUTY_TARGET);
    foreach (enabled[d]) begin
      key  = $sformatf("duty_%s_qp%0d", DUTY_NAME[d], DUTY_QP);
      text = $sformatf("enable duty of %s at qp %0d, at most", DUTY_NAME[d], DUTY_QP);
      if (frame_cycles == 0.0) begin
        target(key, "none", limit, {text, ", not measured"}, 1'b0);
      end else begin
        target(key, $sformatf("%0.1f%%", 100.0 * enabled[d] / frame_cycles), limit, text,
               enabled[d] <= DUTY_TARGET * frame_cycles);
      end
    end

    // fd and rec are budgeted in enabled cycles per macroblock
    limit = $sformatf("%0.0f", ENABLED_PER_MB_TARGET);
    foreach (loop_enabled[d]) begin
      key = $sformatf("enabled_%s_qp%0d", DUTY_NAME[d+1], DUTY_QP);
      text = $sformatf("enabled cycles per macroblock of %s at qp %0d, at most", DUTY_NAME[d+1],
                       DUTY_QP);
      if (duty_mbs == 0.0) begin
        target(key, "none", limit, {text, ", not measured"}, 1'b0);
      end else begin
        target(key, $sformatf("%0.1f", loop_enabled[d] / duty_mbs), limit, text,
               loop_enabled[d] <= ENABLED_PER_MB_TARGET * duty_mbs);
      end
    end

    // a miss counts as one failure without $error, which would stop the run, so that
    // dv/bin/run_tests can tell a listed set of missed targets from any later failure
    if (targets_missed != 0 && enforce_targets) begin
      failures++;
      $display("%0d targets missed", targets_missed);
    end
  endfunction

  initial begin
    string cases;
    string names      [$];
    int    start;
    string hold_text;
    int    hold_words;
    failures = 0;
    cycle    = 0;
    if (!$value$plusargs("build=%s", build_dir)) begin
      build_dir = ".";
    end
    if (!$value$plusargs("cases=%s", cases)) begin
      $fatal(1, "no +cases= given");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 40_000_000;
    end
    enforce_targets    = $test$plusargs("targets");
    address_after_data = $test$plusargs("aw_after_w");
    if ($value$plusargs("b_hold=%s", hold_text)) begin
      if ($sscanf(hold_text, "%d:%d", hold_min, hold_max) != 2 || hold_min > hold_max) begin
        $fatal(1, "bad +b_hold=%s", hold_text);
      end
      response_hold = 1'b1;
    end
    start = 0;
    for (int i = 0; i <= cases.len(); i++) begin
      if (i == cases.len() || cases[i] == ",") begin
        names.push_back(cases.substr(start, i - 1));
        start = i + 1;
      end
    end

    idr_rule     = new();
    apb          = new(apb_if);
    apb.idle_min = 0;
    apb.idle_max = 2;
    if (!$value$plusargs("other_penable=%d", apb.other_pct)) begin
      apb.other_pct = OTHER_PENABLE_PCT;
    end
    apb.release_bus();
    ring_base   = addr_t'(32'h4000_0000);
    ring_size   = 65536;
    reset_armed = 1'b0;
    repeat (5) @(posedge clk);

    if ($test$plusargs("collisions")) begin
      reset_request = 1'b1;
      reset_hit     = 1'b1;
      after_reset();
      check_collisions();
    end
    foreach (names[i]) begin
      run_case(names[i]);
    end

    if (results.size() != 0) begin
      print_results("all cases", results);
      check_targets(results);
    end
    if (u_ring.errors != 0 || u_source.protocol_errors != 0) begin
      failures++;
    end
    check_write_watch();
    if ($value$plusargs("hold_words=%d", hold_words) && hold_most < hold_words) begin
      fail($sformatf("at most %0d words in the output hold, %0d expected", hold_most, hold_words));
    end

    // o_irq may keep its level in the first cycle of a reset, being a register
    if (ports_checked) begin
      case_name = "ports";
      for (int w = 0; w < PORT_WATCHES; w++) begin
        if (w != 2 && port_watch[w] != 0) begin
          fail($sformatf("%s in %0d cycles", PORT_WATCH_NAME[w], port_watch[w]));
        end
      end
      if (first_cycle_setups == 0) begin
        fail("no transfer set up in the first cycle after a reset");
      end
    end
    $display("%0d cycles", cycle);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failures", failures);
    end
    $finish;
  end

endmodule
