module tb_lockstep;
  import alr_pkg::*;
  import alr_apb_driver_pkg::*;
  import alr_idr_rule_pkg::*;

  parameter int unsigned MAX_WIDTH = 7680;
  parameter int unsigned READ_OUTSTANDING = 8;

  // register map
  localparam int unsigned PUSH_WAIT_STATES = 7;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CLK_FORCE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR = 12'h018;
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
  localparam logic [31:0] ID_VALUE = 32'h414C_5201;
  localparam logic [31:0] QP_RESET = 32'h0033_001A;
  localparam logic [31:0] CLK_FORCE_FIELDS = 32'h0000_03FF;
  localparam logic [31:0] IRQ_FRAME_DONE = 32'h1;
  localparam logic [31:0] IRQ_ERROR = 32'h2;
  localparam logic [31:0] IRQ_ABORT_DONE = 32'h4;
  localparam logic [31:0] ERROR_PUSH_INVALID = 32'h01;
  localparam logic [31:0] ERROR_READ_BUS = 32'h04;
  localparam logic [31:0] ERROR_WRITE_BUS = 32'h08;

  localparam int unsigned STALL_LIMIT = 200_000;
  localparam int unsigned OTHER_PENABLE_PCT = 50;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct {
    int unsigned     index;
    int unsigned     width;
    int unsigned     height;
    logic [31:0]     shadow[SHADOW_REGS];
    longint unsigned bytes;
    int unsigned     status;
    int unsigned     idr;
    string           variant;
    bit              after_abort;
    string           name;
  } job_t;

  typedef struct {
    int unsigned job;
    int unsigned slot;
  } queued_t;

  typedef struct {
    int unsigned     job;
    int unsigned     status;
    longint unsigned offset;
    longint unsigned bytes;
  } report_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0]  prdata;
    logic                   pready;
    logic                   pslverr;
    logic                   irq;
    logic                   arvalid;
    logic [AXI_ID_W-1:0]    arid;
    addr_t                  araddr;
    logic [AXI_LEN_W-1:0]   arlen;
    logic [2:0]             arsize;
    logic [1:0]             arburst;
    logic [3:0]             arcache;
    logic [2:0]             arprot;
    logic                   rready;
    logic                   awvalid;
    logic [AXI_ID_W-1:0]    awid;
    addr_t                  awaddr;
    logic [AXI_LEN_W-1:0]   awlen;
    logic [2:0]             awsize;
    logic [1:0]             awburst;
    logic [3:0]             awcache;
    logic [2:0]             awprot;
    logic                   wvalid;
    logic [WR_DATA_W-1:0]   wdata;
    logic [WR_DATA_W/8-1:0] wstrb;
    logic                   wlast;
    logic                   bready;
  } outputs_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   reset_request = 1'b1;
  always #1 clk = ~clk;

  // inputs shared by both copies
  logic                      arready;
  logic                      rvalid;
  logic     [  AXI_ID_W-1:0] rid;
  logic     [ RD_DATA_W-1:0] rdata;
  logic     [           1:0] rresp;
  logic                      rlast;
  logic                      awready;
  logic                      wready;
  logic                      bvalid;
  logic     [  AXI_ID_W-1:0] bid;
  logic     [           1:0] bresp;
  logic     [APB_DATA_W-1:0] forced_pwdata;
  logic     [          31:0] force_mask;

  // outputs of the two copies
  outputs_t                  gated;
  outputs_t                  forced;

  alr_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // the two copies see the same transfers in the same cycles, and only the data of a CLK_FORCE
  // write differs. The forced copy gets it with the bits of force_mask inverted, every field bit
  // by default, so 0 in the gated copy is 0x3FF in the forced one. A CLK_FORCE write is answered
  // the same whatever its data, which lets the ports be compared in every cycle out of reset,
  // configuration included. Only o_prdata of a CLK_FORCE read is left out.
  assign forced_pwdata = apb_if.pwrite && apb_if.paddr == REG_CLK_FORCE ?
      apb_if.pwdata ^ force_mask : apb_if.pwdata;

  assign apb_if.prdata = gated.prdata;
  assign apb_if.pready = gated.pready;
  assign apb_if.pslverr = gated.pslverr;

  alr_top #(
      .MAX_WIDTH       (MAX_WIDTH),
      .READ_OUTSTANDING(READ_OUTSTANDING)
  ) u_gated (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (apb_if.psel),
      .i_penable(apb_if.penable),
      .i_pwrite (apb_if.pwrite),
      .i_paddr  (apb_if.paddr),
      .i_pwdata (apb_if.pwdata),
      .i_pstrb  (apb_if.pstrb),
      .i_pprot  (apb_if.pprot),
      .o_prdata (gated.prdata),
      .o_pready (gated.pready),
      .o_pslverr(gated.pslverr),
      .o_irq    (gated.irq),
      .o_arvalid(gated.arvalid),
      .i_arready(arready),
      .o_arid   (gated.arid),
      .o_araddr (gated.araddr),
      .o_arlen  (gated.arlen),
      .o_arsize (gated.arsize),
      .o_arburst(gated.arburst),
      .o_arcache(gated.arcache),
      .o_arprot (gated.arprot),
      .i_rvalid (rvalid),
      .o_rready (gated.rready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast),
      .o_awvalid(gated.awvalid),
      .i_awready(awready),
      .o_awid   (gated.awid),
      .o_awaddr (gated.awaddr),
      .o_awlen  (gated.awlen),
      .o_awsize (gated.awsize),
      .o_awburst(gated.awburst),
      .o_awcache(gated.awcache),
      .o_awprot (gated.awprot),
      .o_wvalid (gated.wvalid),
      .i_wready (wready),
      .o_wdata  (gated.wdata),
      .o_wstrb  (gated.wstrb),
      .o_wlast  (gated.wlast),
      .i_bvalid (bvalid),
      .o_bready (gated.bready),
      .i_bid    (bid),
      .i_bresp  (bresp)
  );

  alr_top #(
      .MAX_WIDTH       (MAX_WIDTH),
      .READ_OUTSTANDING(READ_OUTSTANDING)
  ) u_forced (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (apb_if.psel),
      .i_penable(apb_if.penable),
      .i_pwrite (apb_if.pwrite),
      .i_paddr  (apb_if.paddr),
      .i_pwdata (forced_pwdata),
      .i_pstrb  (apb_if.pstrb),
      .i_pprot  (apb_if.pprot),
      .o_prdata (forced.prdata),
      .o_pready (forced.pready),
      .o_pslverr(forced.pslverr),
      .o_irq    (forced.irq),
      .o_arvalid(forced.arvalid),
      .i_arready(arready),
      .o_arid   (forced.arid),
      .o_araddr (forced.araddr),
      .o_arlen  (forced.arlen),
      .o_arsize (forced.arsize),
      .o_arburst(forced.arburst),
      .o_arcache(forced.arcache),
      .o_arprot (forced.arprot),
      .i_rvalid (rvalid),
      .o_rready (forced.rready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast),
      .o_awvalid(forced.awvalid),
      .i_awready(awready),
      .o_awid   (forced.awid),
      .o_awaddr (forced.awaddr),
      .o_awlen  (forced.awlen),
      .o_awsize (forced.awsize),
      .o_awburst(forced.awburst),
      .o_awcache(forced.awcache),
      .o_awprot (forced.awprot),
      .o_wvalid (forced.wvalid),
      .i_wready (wready),
      .o_wdata  (forced.wdata),
      .o_wstrb  (forced.wstrb),
      .o_wlast  (forced.wlast),
      .i_bvalid (bvalid),
      .o_bready (forced.bready),
      .i_bid    (bid),
      .i_bresp  (bresp)
  );

  // memories behind the gated copy
  addr_t                  ring_base;
  longint unsigned        ring_size;
  logic            [31:0] host_wrptr;
  logic            [31:0] reader_rdptr;

  alr_axi_rd_mem u_source (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(gated.arvalid),
      .o_arready(arready),
      .i_arid   (gated.arid),
      .i_araddr (gated.araddr),
      .i_arlen  (gated.arlen),
      .i_arsize (gated.arsize),
      .i_arburst(gated.arburst),
      .i_arcache(gated.arcache),
      .i_arprot (gated.arprot),
      .o_rvalid (rvalid),
      .i_rready (gated.rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  alr_axi_wr_ring u_ring (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ring_base  (ring_base),
      .i_ring_size  (32'(ring_size)),
      .i_wrptr      (host_wrptr),
      .o_rdptr      (reader_rdptr),
      .o_rdptr_write(),
      .i_awvalid    (gated.awvalid),
      .o_awready    (awready),
      .i_awid       (gated.awid),
      .i_awaddr     (gated.awaddr),
      .i_awlen      (gated.awlen),
      .i_awsize     (gated.awsize),
      .i_awburst    (gated.awburst),
      .i_awcache    (gated.awcache),
      .i_awprot     (gated.awprot),
      .i_wvalid     (gated.wvalid),
      .o_wready     (wready),
      .i_wdata      (gated.wdata),
      .i_wstrb      (gated.wstrb),
      .i_wlast      (gated.wlast),
      .o_bvalid     (bvalid),
      .i_bready     (gated.bready),
      .o_bid        (bid),
      .o_bresp      (bresp)
  );

  // host state
  alr_apb_driver          apb;
  string                  case_dir;
  longint unsigned        cycle;
  longint unsigned        max_cycles;
  longint unsigned        reset_end;
  int unsigned            failures;
  string                  step;
  int unsigned            line_number;
  bit                     force_changes;
  logic            [31:0] force_value;
  job_t                   jobs                 [          $];
  job_t                   alternates           [int];
  int unsigned            pending              [          $];
  queued_t                queued               [          $];
  report_t                to_verify            [          $];
  logic            [ 7:0] stream               [          $];
  logic            [31:0] shadow               [SHADOW_REGS];
  int unsigned            next_slot;
  int unsigned            frames_checked;
  int unsigned            abort_reports;
  longint unsigned        rdptr;
  longint unsigned        frame_start;
  longint unsigned        last_progress;
  bit                     aborting;
  bit                     abort_by_host;
  bit                     abort_read_error;
  bit                     abort_write_error;
  int unsigned            abort_stage;
  int unsigned            abort_status_seen;
  bit                     read_error_armed;
  bit                     write_error_armed;
  bit                     read_error_reported;
  bit                     write_error_reported;

  // reset requests
  int unsigned            reset_mode;
  longint unsigned        reset_arg;
  longint unsigned        reset_armed_at;
  bit                     reset_armed;
  bit                     reset_hit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles, in %s", cycle, step);
    end
  end

  function automatic void fail(string text);
    failures++;
    $error("%s: %s", step, text);
  endfunction

  function automatic void finish();
    if (u_ring.errors != 0 || u_source.protocol_errors != 0) begin
      failures++;
    end
    $display("%0d cycles, %0d frames checked against the model, %0d abort reports", cycle,
             frames_checked, abort_reports);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failures", failures);
    end
    $finish;
  endfunction

  // port comparison
  function automatic void compare(string port, logic [127:0] gated_value,
                                  logic [127:0] forced_value);
    if (gated_value !== forced_value) begin
      $display("  %-10s gated %0h, forced %0h", port, gated_value, forced_value);
    end
  endfunction

  function automatic void report_difference(outputs_t masked_gated, outputs_t masked_forced);
    $display("first difference in cycle %0d, %0d cycles after reset, in %s:", cycle,
             cycle - reset_end, step);
    compare("o_prdata", masked_gated.prdata, masked_forced.prdata);
    compare("o_pready", masked_gated.pready, masked_forced.pready);
    compare("o_pslverr", masked_gated.pslverr, masked_forced.pslverr);
    compare("o_irq", masked_gated.irq, masked_forced.irq);
    compare("o_arvalid", masked_gated.arvalid, masked_forced.arvalid);
    compare("o_arid", masked_gated.arid, masked_forced.arid);
    compare("o_araddr", masked_gated.araddr, masked_forced.araddr);
    compare("o_arlen", masked_gated.arlen, masked_forced.arlen);
    compare("o_arsize", masked_gated.arsize, masked_forced.arsize);
    compare("o_arburst", masked_gated.arburst, masked_forced.arburst);
    compare("o_arcache", masked_gated.arcache, masked_forced.arcache);
    compare("o_arprot", masked_gated.arprot, masked_forced.arprot);
    compare("o_rready", masked_gated.rready, masked_forced.rready);
    compare("o_awvalid", masked_gated.awvalid, masked_forced.awvalid);
    compare("o_awid", masked_gated.awid, masked_forced.awid);
    compare("o_awaddr", masked_gated.awaddr, masked_forced.awaddr);
    compare("o_awlen", masked_gated.awlen, masked_forced.awlen);
    compare("o_awsize", masked_gated.awsize, masked_forced.awsize);
    compare("o_awburst", masked_gated.awburst, masked_forced.awburst);
    compare("o_awcache", masked_gated.awcache, masked_forced.awcache);
    compare("o_awprot", masked_gated.awprot, masked_forced.awprot);
    compare("o_wvalid", masked_gated.wvalid, masked_forced.wvalid);
    compare("o_wdata", masked_gated.wdata, masked_forced.wdata);
    compare("o_wstrb", masked_gated.wstrb, masked_forced.wstrb);
    compare("o_wlast", masked_gated.wlast, masked_forced.wlast);
    compare("o_bready", masked_gated.bready, masked_forced.bready);
  endfunction

  // address and data outputs have no meaning while their valid is low, and some of them start
  // from random register contents, so they are compared only with their valid
  function automatic outputs_t visible(outputs_t ports);
    if (!ports.arvalid) begin
      ports.araddr = '0;
      ports.arlen  = '0;
    end
    if (!ports.awvalid) begin
      ports.awaddr = '0;
      ports.awlen  = '0;
    end
    if (!ports.wvalid) begin
      ports.wdata = '0;
      ports.wstrb = '0;
      ports.wlast = 1'b0;
    end
    return ports;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      outputs_t masked_gated;
      outputs_t masked_forced;
      bit       force_read;
      masked_gated  = visible(gated);
      masked_forced = visible(forced);
      force_read    = apb_if.psel && !apb_if.pwrite && apb_if.paddr == REG_CLK_FORCE;
      if (force_read) begin
        masked_gated.prdata  = '0;
        masked_forced.prdata = '0;
      end
      if (force_read && apb_if.penable && gated.pready && (
          gated.prdata !== (force_value & CLK_FORCE_FIELDS) ||
          forced.prdata !== ((force_value ^ force_mask) & CLK_FORCE_FIELDS))) begin
        fail($sformatf(
             "CLK_FORCE reads %0h in the gated copy and %0h in the forced one",
             gated.prdata,
             forced.prdata
             ));
      end
      if (masked_gated !== masked_forced) begin
        report_difference(masked_gated, masked_forced);
        fail("the copies differ at their ports");
        finish();
      end
    end
  end

  // write bursts in flight and the last data beat
  longint unsigned write_outstanding;
  longint unsigned last_beat_cycle;
  always @(posedge clk) begin
    if (!rst_n) begin
      write_outstanding <= 0;
    end else begin
      write_outstanding <= write_outstanding + longint'(gated.awvalid && awready)
          - longint'(bvalid && gated.bready);
      if (gated.wvalid && wready) begin
        last_beat_cycle <= cycle;
      end
    end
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
    if (result.waits != ((write && addr == REG_JOB_PUSH) ? PUSH_WAIT_STATES : 0)) begin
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

  // abort causes seen on the bus since the last accepted push, and the idr_pic_id of each
  // report, decided from the statuses read before it
  alr_idr_rule idr_rule;
  bit          abort_since_push;

  always @(posedge clk) begin
    if (rst_n && ((rvalid && gated.rready && rresp[1]) || (bvalid && gated.bready && bresp[1])
        || (apb_if.psel && apb_if.penable && gated.pready && !gated.pslverr && apb_if.pwrite
        && apb_if.paddr == REG_CTRL && apb_if.pwdata[0]))) begin
      abort_since_push = 1'b1;
    end
  end

  // the job takes the model's run with the idr_pic_id that the reports decide
  function automatic void decide_idr(int unsigned index, int unsigned status);
    int unsigned idr;
    job_t        other;
    idr = idr_rule.next(status == FRAME_COMPLETE || status == FRAME_CAP_REACHED,
                        jobs[index].after_abort);
    if (idr == jobs[index].idr) begin
      return;
    end
    if (!alternates.exists(index)) begin
      fail($sformatf(
           "%s takes idr_pic_id %0d by its reports, the model coded it with %0d only",
           jobs[index].name,
           idr,
           jobs[index].idr
           ));
      return;
    end
    other             = alternates[index];
    other.after_abort = jobs[index].after_abort;
    alternates[index] = jobs[index];
    jobs[index]       = other;
  endfunction

  function automatic void load_bytes(string path, ref logic [7:0] data[$]);
    int fd;
    int value;
    data.delete();
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    for (value = $fgetc(fd); value >= 0; value = $fgetc(fd)) begin
      data.push_back(value[7:0]);
    end
    $fclose(fd);
  endfunction

  function automatic string job_file(int unsigned index, string suffix);
    return $sformatf("%s/job_%0d%s", case_dir, index, suffix);
  endfunction

  // the model's output for the idr_pic_id that the job takes
  function automatic string model_file(int unsigned index, string suffix);
    return job_file(index, {jobs[index].variant, suffix});
  endfunction

  // ring reader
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

  // frames against the model
  task automatic check_frame(int unsigned index, longint unsigned first, longint unsigned bytes);
    logic [7:0] expected[$];
    load_bytes(model_file(index, ".264"), expected);
    if (bytes != expected.size()) begin
      fail($sformatf(
           "%s: %0d bytes reported, model wrote %0d", jobs[index].name, bytes, expected.size()));
    end
    for (longint unsigned i = 0; i < bytes && i < expected.size(); i++) begin
      if (stream[first+i] !== expected[i]) begin
        fail($sformatf(
             "%s: stream byte %0d is %02h, model %02h",
             jobs[index].name,
             i,
             stream[first+i],
             expected[i]
             ));
        break;
      end
    end
    frames_checked++;
  endtask

  // partly written frames of an abort are a prefix of the model's streams
  task automatic check_partial(report_t report, longint unsigned stop);
    logic [7:0] expected[$];
    logic [7:0] part    [$];
    foreach (to_verify[i]) begin
      if (to_verify[i].status != FRAME_COMPLETE && to_verify[i].status != FRAME_CAP_REACHED &&
          to_verify[i].status != FRAME_CANCELLED) begin
        load_bytes(model_file(to_verify[i].job, ".264"), part);
        expected = {expected, part};
      end
    end
    for (longint unsigned i = frame_start; i < stop; i++) begin
      if (i - frame_start >= expected.size() || stream[i] !== expected[i-frame_start]) begin
        fail($sformatf(
             "%s: byte %0d of the partly written frame differs from the model",
             jobs[report.job].name,
             i - frame_start
             ));
        break;
      end
    end
    $display("%s: %0d bytes of %s written before the abort", step, stop - frame_start,
             jobs[report.job].name);
  endtask

  // reports in push order, once their bytes have been read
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
        frame_start += report.bytes;
      end else begin
        longint unsigned stop;
        stop = frame_start + (report.offset + ring_size - frame_start % ring_size) % ring_size;
        if (stream.size() < stop) begin
          break;
        end
        if (report.bytes != 0) begin
          fail($sformatf("%s: aborted with %0d bytes reported", jobs[report.job].name, report.bytes
               ));
        end
        if (stop > frame_start) begin
          check_partial(report, stop);
        end
        frame_start = stop;
      end
      void'(to_verify.pop_front());
      last_progress = cycle;
    end
  endtask

  // error causes, read and cleared
  task automatic read_errors(input logic [31:0] expected = '0);
    logic [31:0] errors;
    reg_read(REG_ERROR, errors);
    if (reset_hit) begin
      return;
    end
    if ((errors & expected) != expected) begin
      fail($sformatf("ERROR %05b, expected bits %05b", errors[4:0], expected[4:0]));
    end
    if ((errors & ERROR_READ_BUS) != 0) begin
      if (!read_error_armed) begin
        fail("read bus error with no error range set");
      end
      abort_read_error = 1'b1;
      aborting         = 1'b1;
    end
    if ((errors & ERROR_WRITE_BUS) != 0) begin
      if (!write_error_armed) begin
        fail("write bus error with none injected");
      end
      abort_write_error = 1'b1;
      aborting          = 1'b1;
    end
    if ((errors & ~(ERROR_READ_BUS | ERROR_WRITE_BUS | expected)) != 0) begin
      fail($sformatf("unexpected ERROR %05b", errors[4:0]));
    end
    if (errors != 0) begin
      reg_write(REG_ERROR, errors);
    end
  endtask

  // jobs start in push order, so the reports of an abort run from complete frames through
  // started ones to cancelled ones
  task automatic check_status(queued_t entry, int unsigned status);
    int unsigned stage;
    if (status != FRAME_COMPLETE && status != FRAME_CAP_REACHED && !aborting) begin
      read_errors();
    end
    stage = status == FRAME_COMPLETE || status == FRAME_CAP_REACHED ? 0 :
        status == FRAME_CANCELLED ? 2 : 1;
    if (stage == 0) begin
      if (status != jobs[entry.job].status) begin
        fail($sformatf(
             "%s reports %0d, model %0d", jobs[entry.job].name, status, jobs[entry.job].status));
      end
    end else if (!aborting) begin
      fail($sformatf("%s reports status %0d outside an abort", jobs[entry.job].name, status));
    end
    if (aborting && stage < abort_stage) begin
      fail($sformatf(
           "%s reports %0d after a report of stage %0d in the same abort",
           jobs[entry.job].name,
           status,
           abort_stage
           ));
    end
    if (aborting) begin
      abort_stage = stage;
    end
    if (stage != 1) begin
      return;
    end
    abort_reports++;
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
  endtask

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
      decide_idr(entry.job, report.status);
      check_status(entry, report.status);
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
    frame_done = 1'b0;
    abort_done = 1'b0;
    reg_read(REG_IRQ_STATUS, causes);
    if (reset_hit || causes[2:0] == 3'b000) begin
      return;
    end
    @(negedge clk);
    if (!gated.irq) begin
      fail($sformatf("IRQ_STATUS %03b with every cause enabled, o_irq low", causes[2:0]));
    end
    @(posedge clk);
    reg_write(REG_IRQ_STATUS, causes);
    if ((causes & IRQ_ERROR) != 0) begin
      read_errors();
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

  task automatic try_push();
    apb_result_t result;
    if (pending.size() == 0 || aborting || queued.size() == JOB_SLOTS) begin
      return;
    end
    for (int r = 0; r < SHADOW_REGS; r++) begin
      write_shadow(r, jobs[pending[0]].shadow[r]);
    end
    if (reset_hit) begin
      return;
    end
    apb.transfer(1'b1, REG_JOB_PUSH, '0, 4'hf, result);
    if (result.dropped || reset_hit) begin
      return;
    end
    if (result.waits != PUSH_WAIT_STATES) begin
      fail($sformatf("push completed after %0d wait states", result.waits));
    end
    // an error response can start an abort during the wait states of a push, and that abort can
    // end before the host sees it, so a refusal is checked against ERROR alone
    if (result.error) begin
      read_errors(ERROR_PUSH_INVALID);
      if (!aborting && !reset_hit) begin
        fail($sformatf("push of %s refused outside an abort", jobs[pending[0]].name));
      end
      return;
    end
    queued.push_back('{job: pending[0], slot: next_slot});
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
    if (force_changes && $urandom_range(31) == 0) begin
      logic [31:0] data;
      force_value = $urandom & CLK_FORCE_FIELDS;
      reg_write(REG_CLK_FORCE, force_value);
      reg_read(REG_CLK_FORCE, data);
    end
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
      abort_stage       = 0;
      abort_status_seen = 0;
    end
    if (progress_before == last_progress) begin
      wait_cycles($urandom_range(16, 4));
    end
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("%s: %0d pending, %0d allocated, %0d reports to check, %0d bytes read", step,
               pending.size(), queued.size(), to_verify.size(), stream.size());
      $display("%s: %0d read and %0d write bursts outstanding, RING_WRPTR %0d", step,
               u_source.outstanding(), write_outstanding, host_wrptr);
      fail($sformatf("no progress for %0d cycles", STALL_LIMIT));
      finish();
    end
  endtask

  task automatic drain();
    while (!reset_hit && (pending.size() != 0 || queued.size() != 0 || to_verify.size() != 0)) begin
      service();
    end
    if (read_error_armed && !read_error_reported) begin
      fail("read error range set but no frame reported a read error");
    end
    if (write_error_armed && !write_error_reported) begin
      fail("write error injected but no frame reported a write error");
    end
  endtask

  // reset of both copies and their memories
  always @(posedge clk) begin
    if (reset_armed && rst_n) begin
      bit fire;
      case (reset_mode)
        0: fire = cycle - reset_armed_at >= reset_arg;
        1: fire = u_source.outstanding() >= reset_arg;
        default: fire = write_outstanding >= reset_arg;
      endcase
      if (fire) begin
        $display("%s: reset in cycle %0d with %0d read and %0d write bursts outstanding", step,
                 cycle, u_source.outstanding(), write_outstanding);
        reset_request = 1'b1;
        reset_hit     = 1'b1;
        reset_armed   = 1'b0;
      end
    end
    rst_n <= !reset_request;
  end

  task automatic after_reset();
    logic [31:0] data;
    host_wrptr = 0;
    repeat ($urandom_range(20, 4)) @(posedge clk);
    reset_request = 1'b0;
    @(posedge clk);
    reset_hit = 1'b0;
    reset_end = cycle;
    reg_read(REG_ID, data);
    if (data != ID_VALUE) begin
      fail($sformatf("ID %08h after reset", data));
    end

    // CLK_FORCE 0 here is every field bit set in the forced copy
    force_value = '0;
    reg_write(REG_CLK_FORCE, force_value);
    reg_read(REG_CLK_FORCE, data);
    reg_write(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ERROR | IRQ_ABORT_DONE);

    queued.delete();
    to_verify.delete();
    pending.delete();
    idr_rule.restart();
    abort_since_push  = 1'b0;
    next_slot         = 0;
    aborting          = 1'b0;
    abort_by_host     = 1'b0;
    abort_read_error  = 1'b0;
    abort_write_error = 1'b0;
    abort_stage       = 0;
    abort_status_seen = 0;
    u_ring.hold(0);
    for (int r = 0; r < SHADOW_REGS; r++) begin
      shadow[r] = '0;
    end
    shadow[6]     = QP_RESET;
    last_progress = cycle;
    program_ring(addr_t'(32'h4000_0000), 65536);
  endtask

  task automatic program_ring(addr_t base, longint unsigned size);
    reg_write(REG_RING_BASE, base);
    reg_write(REG_RING_SIZE, 32'(size));
    ring_base  = base;
    ring_size  = size;
    host_wrptr = 0;
    u_ring.restart();
    rdptr       = 0;
    frame_start = 0;
    stream.delete();
  endtask

  task automatic do_reset(int unsigned mode, longint unsigned arg);
    reset_mode     = mode;
    reset_arg      = arg;
    reset_armed_at = cycle;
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
  endtask

  // the jobs listed before the abort are pushed before its condition is tested
  task automatic do_abort(int unsigned mode, longint unsigned arg);
    longint unsigned since;
    bit              pushed;
    since = cycle;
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
      if (pushed && mode == 2 && cycle - last_beat_cycle >= arg &&
          (longint'(host_wrptr) + ring_size - rdptr) % ring_size > ring_size / 2) begin
        $display("%s: ring full, %0d of %0d bytes unread, no write for %0d cycles", step,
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
    $display("%s: abort in cycle %0d with %0d read and %0d write bursts outstanding", step, cycle,
             u_source.outstanding(), write_outstanding);
    reg_write(REG_CTRL, 32'h1);
    while (aborting && !reset_hit) begin
      service();
    end
    u_ring.hold(0);
    drain();
  endtask

  // command list of the prepare step, in the top-level case format
  task automatic load_job(string line);
    job_t        job;
    string       keyword;
    int unsigned accept;
    int unsigned mbs;
    int unsigned qp;
    int unsigned bin_count;
    int unsigned full_push;
    int unsigned flags;
    int unsigned mb_bits;
    if ($sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s",
            keyword,
            job.index,
            accept,
            job.width,
            job.height,
            mbs,
            qp,
            job.shadow[0],
            job.shadow[1],
            job.shadow[2],
            job.shadow[3],
            job.shadow[4],
            job.shadow[5],
            job.shadow[6],
            job.shadow[7],
            job.shadow[8],
            job.shadow[9],
            bin_count,
            job.bytes,
            full_push,
            flags,
            mb_bits,
            job.status,
            job.idr,
            job.name
        ) != 25) begin
      $fatal(1, "bad job line: %s", line);
    end
    if (!accept || full_push != 0 || job.index != jobs.size()) begin
      $fatal(1, "job line not supported here: %s", line);
    end
    u_source.load_nv12_file(job_file(job.index, ".nv12"), 0, job.width, job.height, job.shadow[0],
                            job.shadow[2], job.shadow[1], job.shadow[3]);
    jobs.push_back(job);
    pending.push_back(job.index);
  endtask

  task automatic run_command(string line);
    string           keyword;
    longint unsigned first;
    longint unsigned second;
    int unsigned     values  [12];
    void'($sscanf(line, "%s", keyword));
    line_number++;
    step = $sformatf("line %0d (%s)", line_number, keyword);
    case (keyword)
      "ring": begin
        void'($sscanf(line, "%s %d %d", keyword, first, second));
        drain();
        program_ring(addr_t'(first), second);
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
        job_t job;
        void'($sscanf(line, "%s %d", keyword, first));
        job = jobs[first];
        void'($sscanf(
            line, "%s %d %d %d %d %d", keyword, first, values[0], job.bytes, values[1], job.status
        ));
        job.idr           = 1 - job.idr;
        job.variant       = "_alt";
        alternates[first] = job;
      end
      "drain": drain();
      "hold": begin
        void'($sscanf(line, "%s %d", keyword, first));
        u_ring.hold(int'(first));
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
        read_error_armed    = 1'b1;
        read_error_reported = 1'b0;
      end
      "write_error": begin
        void'($sscanf(line, "%s %d", keyword, values[0]));
        u_ring.error_resp = 2'(values[0]);
        u_ring.inject_error(1, 1);
        write_error_armed    = 1'b1;
        write_error_reported = 1'b0;
      end
      "clear_errors": begin
        drain();
        u_source.clear_error_range();
        u_ring.inject_error(0, 0);
        read_error_armed  = 1'b0;
        write_error_armed = 1'b0;
      end
      default: $fatal(1, "unknown command: %s", line);
    endcase
    if (reset_hit) begin
      after_reset();
    end
  endtask

  initial begin
    string build_dir;
    string line;
    int    fd;
    failures       = 0;
    cycle          = 0;
    reset_end      = 0;
    frames_checked = 0;
    abort_reports  = 0;
    step           = "reset";
    line_number    = 0;
    force_value    = '0;
    reset_armed    = 1'b0;
    reset_hit      = 1'b1;
    if (!$value$plusargs("build=%s", build_dir)) begin
      build_dir = ".";
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 4_000_000;
    end
    if (!$value$plusargs("force_mask=%h", force_mask)) begin
      force_mask = CLK_FORCE_FIELDS;
    end
    force_changes = $test$plusargs("force_changes");
    case_dir      = {build_dir, "/lockstep"};
    fd            = $fopen({case_dir, "/commands.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "no command list in %s", case_dir);
    end
    $display("CLK_FORCE of the forced copy is that of the gated copy xor %03h", force_mask);

    idr_rule      = new();
    apb           = new(apb_if);
    apb.idle_min  = 0;
    apb.idle_max  = 2;
    apb.other_pct = OTHER_PENABLE_PCT;
    apb.release_bus();
    u_source.latency_min  = 1;
    u_source.latency_max  = 300;
    u_source.ar_stall_pct = 20;
    u_source.r_stall_pct  = 10;
    repeat (5) @(posedge clk);
    after_reset();

    while ($fgets(
        line, fd
    ) > 0) begin
      run_command(line);
    end
    $fclose(fd);
    step = "final drain";
    drain();
    finish();
  end

endmodule
