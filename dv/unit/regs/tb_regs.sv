module tb_regs;

  import alr_pkg::*;
  import alr_apb_driver_pkg::*;
  import tb_regs_cap_pkg::*;

  parameter int unsigned MAX_WIDTH = 7680;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_OPS = 3000;
  localparam int unsigned PUSH_WAIT_STATES = 7;

  // register map, typed from doc/interface.rst
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_CLK_FORCE = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_ERROR = 12'h018;
  localparam logic [11:0] ADDR_LEVEL_IDC = 12'h01C;
  localparam logic [11:0] ADDR_RING_BASE = 12'h020;
  localparam logic [11:0] ADDR_RING_SIZE = 12'h024;
  localparam logic [11:0] ADDR_RING_RDPTR = 12'h028;
  localparam logic [11:0] ADDR_RING_WRPTR = 12'h02C;
  localparam logic [11:0] ADDR_LUMA_ADDR = 12'h040;
  localparam logic [11:0] ADDR_CHROMA_ADDR = 12'h044;
  localparam logic [11:0] ADDR_LUMA_STRIDE = 12'h048;
  localparam logic [11:0] ADDR_CHROMA_STRIDE = 12'h04C;
  localparam logic [11:0] ADDR_SIZE = 12'h050;
  localparam logic [11:0] ADDR_SLICE_MBS = 12'h054;
  localparam logic [11:0] ADDR_QP = 12'h058;
  localparam logic [11:0] ADDR_TARGET_BITS = 12'h05C;
  localparam logic [11:0] ADDR_BYTE_CAP = 12'h060;
  localparam logic [11:0] ADDR_OPTIONS = 12'h064;
  localparam logic [11:0] ADDR_JOB_PUSH = 12'h068;
  localparam logic [11:0] ADDR_REPORT_INFO = 12'h080;
  localparam logic [11:0] ADDR_REPORT_OFFSET = 12'h084;
  localparam logic [11:0] ADDR_REPORT_BYTES = 12'h088;
  localparam logic [11:0] ADDR_REPORT_POP = 12'h08C;

  localparam logic [31:0] ID_VALUE = 32'h414C_5201;
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_ABORT_DONE = 2;
  localparam int unsigned ERR_PUSH_INVALID = 0;
  localparam int unsigned ERR_PUSH_FULL = 1;
  localparam int unsigned ERR_READ_BUS = 2;
  localparam int unsigned ERR_WRITE_BUS = 3;
  localparam int unsigned ERR_POP_EMPTY = 4;
  localparam logic [2:0] ST_COMPLETE = 3'd0;
  localparam logic [2:0] ST_CAP_REACHED = 3'd1;
  localparam logic [2:0] ST_ABORTED = 3'd2;
  localparam logic [2:0] ST_READ_ERROR = 3'd3;
  localparam logic [2:0] ST_WRITE_ERROR = 3'd4;
  localparam logic [2:0] ST_CANCELLED = 3'd5;
  localparam logic [9:0] ALL_IDLE = '1;

  typedef enum {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     offset;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_desc_t;

  reg_desc_t map[$];

  function automatic void build_map();
    map = '{
        '{"ID", ADDR_ID, ACCESS_RO, ID_VALUE, 32'h0},
        '{"CTRL", ADDR_CTRL, ACCESS_WO, 32'h0, 32'h1},
        '{"STATUS", ADDR_STATUS, ACCESS_RO, 32'h0, 32'h0},
        '{"CLK_FORCE", ADDR_CLK_FORCE, ACCESS_RW, 32'h0, 32'h3FF},
        '{"IRQ_STATUS", ADDR_IRQ_STATUS, ACCESS_W1C, 32'h0, 32'h7},
        '{"IRQ_ENABLE", ADDR_IRQ_ENABLE, ACCESS_RW, 32'h0, 32'h7},
        '{"ERROR", ADDR_ERROR, ACCESS_W1C, 32'h0, 32'h1F},
        '{"LEVEL_IDC", ADDR_LEVEL_IDC, ACCESS_RW, 32'h3E, 32'hFF},
        '{"RING_BASE", ADDR_RING_BASE, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
        '{"RING_SIZE", ADDR_RING_SIZE, ACCESS_RW, 32'h1000, 32'hFFFF_FFFF},
        '{"RING_RDPTR", ADDR_RING_RDPTR, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
        '{"RING_WRPTR", ADDR_RING_WRPTR, ACCESS_RO, 32'h0, 32'h0},
        '{"LUMA_ADDR", ADDR_LUMA_ADDR, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
        '{"CHROMA_ADDR", ADDR_CHROMA_ADDR, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
        '{"LUMA_STRIDE", ADDR_LUMA_STRIDE, ACCESS_RW, 32'h0, 32'hFFFF},
        '{"CHROMA_STRIDE", ADDR_CHROMA_STRIDE, ACCESS_RW, 32'h0, 32'hFFFF},
        '{"SIZE", ADDR_SIZE, ACCESS_RW, 32'h0, 32'h1FFF_1FFF},
        '{"SLICE_MBS", ADDR_SLICE_MBS, ACCESS_RW, 32'h0, 32'h1_FFFF},
        '{"QP", ADDR_QP, ACCESS_RW, 32'h0033_001A, 32'h013F_3F3F},
        '{"TARGET_BITS", ADDR_TARGET_BITS, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
        '{"BYTE_CAP", ADDR_BYTE_CAP, ACCESS_RW, 32'h0, 32'hFFFF_FFFF},
        '{"OPTIONS", ADDR_OPTIONS, ACCESS_RW, 32'h0, 32'h0007_1F01},
        '{"JOB_PUSH", ADDR_JOB_PUSH, ACCESS_WO, 32'h0, 32'h0},
        '{"REPORT_INFO", ADDR_REPORT_INFO, ACCESS_RO, 32'h0, 32'h0},
        '{"REPORT_OFFSET", ADDR_REPORT_OFFSET, ACCESS_RO, 32'h0, 32'h0},
        '{"REPORT_BYTES", ADDR_REPORT_BYTES, ACCESS_RO, 32'h0, 32'h0},
        '{"REPORT_POP", ADDR_REPORT_POP, ACCESS_WO, 32'h0, 32'h0}
    };
  endfunction

  function automatic int find_reg(logic [11:0] offset);
    foreach (map[index]) begin
      if (map[index].offset == offset) begin
        return index;
      end
    end
    return -1;
  endfunction

  // clock, reset and the block
  logic                           clk;
  logic                           rst_n;
  job_t          [ JOB_SLOTS-1:0] jobs;
  logic                           start_valid;
  logic                           start_ready;
  frame_tag_t                     start_frame;
  logic                           flush;
  logic          [UNIT_COUNT-1:0] unit_idle;
  logic          [UNIT_COUNT-1:0] clk_force;
  logic                           read_error;
  logic                           write_error;
  logic                           report_valid;
  frame_report_t                  report;
  logic          [    ADDR_W-1:0] ring_base;
  logic          [          31:0] ring_size;
  logic          [          31:0] ring_rdptr;
  logic                           ring_rdptr_moved;
  logic                           ring_restart;
  logic          [          31:0] ring_wrptr;
  logic                           irq;

  alr_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // access phases of other completers on the shared bus, whose PENABLE the block also sees
  int unsigned other_percent;
  logic        other_penable;
  logic        bus_penable;
  int unsigned other_cycles;

  always @(posedge clk) begin
    other_penable <= ($urandom_range(99) < other_percent);
    if (rst_n && bus_penable && !apb.psel) begin
      other_cycles <= other_cycles + 1;
    end
  end

  assign bus_penable = apb.psel ? apb.penable : other_penable;

  alr_regs #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (apb.psel),
      .i_penable         (bus_penable),
      .i_pwrite          (apb.pwrite),
      .i_paddr           (apb.paddr),
      .i_pwdata          (apb.pwdata),
      .i_pstrb           (apb.pstrb),
      .i_pprot           (apb.pprot),
      .o_prdata          (apb.prdata),
      .o_pready          (apb.pready),
      .o_pslverr         (apb.pslverr),
      .o_irq             (irq),
      .o_jobs            (jobs),
      .o_start_valid     (start_valid),
      .i_start_ready     (start_ready),
      .o_start_frame     (start_frame),
      .o_flush           (flush),
      .i_unit_idle       (unit_idle),
      .o_clk_force       (clk_force),
      .i_read_error      (read_error),
      .i_write_error     (write_error),
      .i_report_valid    (report_valid),
      .i_report          (report),
      .o_ring_base       (ring_base),
      .o_ring_size       (ring_size),
      .o_ring_rdptr      (ring_rdptr),
      .o_ring_rdptr_moved(ring_rdptr_moved),
      .o_ring_restart    (ring_restart),
      .i_ring_wrptr      (ring_wrptr)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // unit side, driven by the directed steps or by the random models
  bit                             auto_units;
  logic                           manual_start_ready;
  logic          [UNIT_COUNT-1:0] manual_idle;
  logic                           manual_read_error;
  logic                           manual_write_error;
  logic                           manual_report_valid;
  frame_report_t                  manual_report;
  logic          [          31:0] manual_wrptr;
  logic                           auto_start_ready;
  logic          [UNIT_COUNT-1:0] auto_idle;
  logic                           auto_read_error;
  logic                           auto_write_error;
  logic                           auto_report_valid;
  frame_report_t                  auto_report;
  logic          [          31:0] auto_wrptr;

  assign start_ready  = auto_units ? auto_start_ready : manual_start_ready;
  assign unit_idle    = auto_units ? auto_idle : manual_idle;
  assign read_error   = auto_units ? auto_read_error : manual_read_error;
  assign write_error  = auto_units ? auto_write_error : manual_write_error;
  assign report_valid = auto_units ? auto_report_valid : manual_report_valid;
  assign report       = auto_units ? auto_report : manual_report;
  assign ring_wrptr   = auto_units ? auto_wrptr : manual_wrptr;

  tb_regs_units unit_models (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (auto_units),
      .start_valid (start_valid),
      .start_frame (start_frame),
      .flush       (flush),
      .ring_restart(ring_restart),
      .ring_size   (ring_size),
      .start_ready (auto_start_ready),
      .unit_idle   (auto_idle),
      .read_error  (auto_read_error),
      .write_error (auto_write_error),
      .report_valid(auto_report_valid),
      .report      (auto_report),
      .ring_wrptr  (auto_wrptr)
  );

  tb_regs_model #(
      .MAX_WIDTH(MAX_WIDTH)
  ) model (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (apb.psel),
      .penable         (bus_penable),
      .pwrite          (apb.pwrite),
      .paddr           (apb.paddr),
      .pwdata          (apb.pwdata),
      .pstrb           (apb.pstrb),
      .prdata          (apb.prdata),
      .pready          (apb.pready),
      .pslverr         (apb.pslverr),
      .irq             (irq),
      .jobs            (jobs),
      .start_valid     (start_valid),
      .start_ready     (start_ready),
      .start_frame     (start_frame),
      .flush           (flush),
      .unit_idle       (unit_idle),
      .clk_force       (clk_force),
      .read_error      (read_error),
      .write_error     (write_error),
      .report_valid    (report_valid),
      .report          (report),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_rdptr      (ring_rdptr),
      .ring_rdptr_moved(ring_rdptr_moved),
      .ring_restart    (ring_restart),
      .ring_wrptr      (ring_wrptr)
  );

  // monitors
  frame_tag_t  start_log    [$];
  int unsigned abort_lengths[$];
  int unsigned flush_run;
  int unsigned restarts;
  int unsigned rdptr_moves;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_run <= 0;
    end else begin
      if (flush) begin
        flush_run <= flush_run + 1;
      end else if (flush_run != 0) begin
        abort_lengths.push_back(flush_run);
        flush_run <= 0;
      end
      if (ring_restart) begin
        restarts <= restarts + 1;
      end
      if (ring_rdptr_moved) begin
        rdptr_moves <= rdptr_moves + 1;
      end
    end
  end

  alr_apb_driver host;

  // checks
  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  function automatic void check_eq(string what, logic [31:0] got, logic [31:0] expected);
    if (got !== expected) begin
      fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, expected));
    end
  endfunction

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, bit expect_error = 0,
                           logic [3:0] strb = 4'hf);
    apb_result_t result;
    host.write(addr, data, result, strb);
    if (result.dropped) begin
      fail($sformatf("write 0x%03h dropped", addr));
    end
    if (result.error !== expect_error) begin
      fail($sformatf(
           "write 0x%03h = 0x%08h strobe %h: pslverr %0b, expected %0b",
           addr,
           data,
           strb,
           result.error,
           expect_error
           ));
    end
    if (result.waits != ((addr == ADDR_JOB_PUSH) ? PUSH_WAIT_STATES : 0)) begin
      fail($sformatf("write 0x%03h took %0d wait states", addr, result.waits));
    end
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    apb_result_t result;
    host.read(addr, result);
    data = result.data;
    if (result.dropped) begin
      fail($sformatf("read 0x%03h dropped", addr));
    end
    if (result.error !== expect_error) begin
      fail($sformatf("read 0x%03h: pslverr %0b, expected %0b", addr, result.error, expect_error));
    end
    if (result.waits != 0) begin
      fail($sformatf("read 0x%03h took %0d wait states", addr, result.waits));
    end
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    check_eq($sformatf("read 0x%03h %s", addr, what), data, expected);
  endtask

  task automatic expect_field(logic [11:0] addr, int lsb, int width, logic [31:0] expected,
                              string what);
    logic [31:0] data;
    read_reg(addr, data);
    check_eq(what, (data >> lsb) & ((64'd1 << width) - 1), expected);
  endtask

  task automatic wait_cycles(int unsigned cycles);
    host.idle(cycles);
  endtask

  // shadow job registers as the host writes them
  typedef struct {
    logic [31:0] luma_addr;
    logic [31:0] chroma_addr;
    logic [31:0] luma_stride;
    logic [31:0] chroma_stride;
    logic [31:0] width;
    logic [31:0] height;
    logic [31:0] slice_mbs;
    logic [31:0] qp;
    logic [31:0] target_bits;
    logic [31:0] byte_cap;
    logic [31:0] options;
  } job_regs_t;

  function automatic longint job_mbs(job_regs_t job);
    return longint'((job.width + 15) / 16) * longint'((job.height + 15) / 16);
  endfunction

  function automatic job_regs_t baseline_job();
    return
    '{
        luma_addr: 32'h1000_0000,
        chroma_addr: 32'h1100_0000,
        luma_stride: 2048,
        chroma_stride: 2048,
        width: 1920,
        height: 1080,
        slice_mbs: 120,
        qp: 32'h0033_001E,
        target_bits: 1_000_000,
        byte_cap: 0,
        options: 32'h0
    }
    ;
  endfunction

  task automatic write_job(job_regs_t job);
    write_reg(ADDR_LUMA_ADDR, job.luma_addr);
    write_reg(ADDR_CHROMA_ADDR, job.chroma_addr);
    write_reg(ADDR_LUMA_STRIDE, job.luma_stride);
    write_reg(ADDR_CHROMA_STRIDE, job.chroma_stride);
    write_reg(ADDR_SIZE, (job.height << 16) | job.width);
    write_reg(ADDR_SLICE_MBS, job.slice_mbs);
    write_reg(ADDR_QP, job.qp);
    write_reg(ADDR_TARGET_BITS, job.target_bits);
    write_reg(ADDR_BYTE_CAP, job.byte_cap);
    write_reg(ADDR_OPTIONS, job.options);
  endtask

  task automatic push(bit expect_error = 0);
    write_reg(ADDR_JOB_PUSH, $urandom, expect_error);
  endtask

  task automatic pop(bit expect_error = 0);
    write_reg(ADDR_REPORT_POP, $urandom, expect_error);
  endtask

  // a transfer in progress drops itself when it sees the reset
  task automatic reset_dut(int unsigned cycles = 3);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // The requester is not reset with the block, so it keeps its transfer on the bus through the
  // reset until pready. The reset starts after the setup phase, or with setup_in_reset the setup
  // phase is the last reset cycle.
  task automatic held_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                               input int unsigned reset_cycles, input bit setup_in_reset,
                               output apb_result_t result);
    result = '{data: '0, error: 1'b0, waits: 0, dropped: 1'b0};

    // start a cycle after the last transfer, because the simulator can let the end of a
    // transfer in the same time step win over this setup phase
    host.idle(1);
    if (setup_in_reset) begin
      rst_n <= 1'b0;
      repeat (reset_cycles - 1) @(posedge clk);
    end
    host.vif.psel    <= 1'b1;
    host.vif.penable <= 1'b0;
    host.vif.pwrite  <= write;
    host.vif.paddr   <= addr;
    host.vif.pwdata  <= data;
    host.vif.pstrb   <= write ? 4'hf : 4'h0;
    @(posedge clk);

    host.vif.penable <= 1'b1;
    if (!setup_in_reset) begin
      rst_n <= 1'b0;
      repeat (reset_cycles) @(posedge clk);
    end
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      if (apb.pready) begin
        result.data  = apb.prdata;
        result.error = apb.pslverr;
        break;
      end
      result.waits++;
      if (result.waits > host.wait_limit) begin
        fail($sformatf("transfer at 0x%03h held through a reset got no pready", addr));
        result.dropped = 1'b1;
        break;
      end
    end
    host.release_bus();
  endtask

  task automatic check_refused(string what, apb_result_t result);
    if (result.dropped) begin
      return;
    end
    if (!result.error || result.data != '0 || result.waits != 1) begin
      fail($sformatf(
           "%s: pslverr %0b, data 0x%08h after %0d wait states, expected a refusal after one",
           what,
           result.error,
           result.data,
           result.waits
           ));
    end
  endtask

  // unit stand-ins for the directed steps
  task automatic start_frames(int unsigned frames);
    int unsigned seen;
    int unsigned waited;
    seen   = 0;
    waited = 0;
    manual_start_ready <= 1'b1;
    while (seen < frames) begin
      @(posedge clk);
      if (start_valid && manual_start_ready) begin
        start_log.push_back(start_frame);
        seen++;
      end
      if (++waited > 100) begin
        fail($sformatf("only %0d of %0d frames started", seen, frames));
        break;
      end
    end
    manual_start_ready <= 1'b0;
  endtask

  task automatic send_report(int unsigned job, logic [31:0] offset, logic [31:0] bytes,
                             frame_status_e status);
    manual_report_valid <= 1'b1;
    manual_report       <= '{job: JOB_W'(job), start_offset: offset, bytes: bytes, status: status};
    @(posedge clk);
    manual_report_valid <= 1'b0;
  endtask

  task automatic pulse_errors(bit read, bit write, int unsigned delay = 0);
    repeat (delay) @(posedge clk);
    manual_read_error  <= read;
    manual_write_error <= write;
    @(posedge clk);
    manual_read_error  <= 1'b0;
    manual_write_error <= 1'b0;
  endtask

  task automatic wait_abort_end();
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((flush || flush_run == 0) && waited < 200);
    if (flush) begin
      fail("abort did not end");
    end
    @(posedge clk);
  endtask

  task automatic expect_report(int unsigned job, logic [2:0] status, logic [31:0] offset,
                               logic [31:0] bytes, string what);
    expect_reg(ADDR_REPORT_INFO, (32'(status) << 8) | (job << 4) | 1, {what, " info"});
    expect_reg(ADDR_REPORT_OFFSET, offset, {what, " offset"});
    expect_reg(ADDR_REPORT_BYTES, bytes, {what, " bytes"});
  endtask

  task automatic clear_sticky();
    write_reg(ADDR_ERROR, 32'h1F);
    write_reg(ADDR_IRQ_STATUS, 32'h7);
  endtask

  // directed steps
  task automatic test_first_cycle_after_reset();
    logic [31:0] data;

    $display("step: access in the first cycle after reset");
    reset_dut(5);
    fork
      expect_reg(ADDR_ID, ID_VALUE, "first read after reset");
      begin
        @(posedge clk);
        if (!(apb.psel && !apb.penable && rst_n)) begin
          fail("setup phase not in the first cycle after reset");
        end
      end
    join

    reset_dut(2);
    write_reg(ADDR_LEVEL_IDC, 32'd40);
    expect_reg(ADDR_LEVEL_IDC, 32'd40);

    reset_dut(2);
    push(1);
    expect_reg(ADDR_ERROR, 32'h1, "push of the reset shadow job");
    read_reg(ADDR_STATUS, data);
    check_eq("queue after a refused push", data[2:0], 0);
  endtask

  task automatic test_reset_values_and_access();
    logic [11:0] unmapped[] = '{
        12'h030,
        12'h03C,
        12'h06C,
        12'h07C,
        12'h090,
        12'h100,
        12'h800,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h006,
        12'h041
    };
    logic [31:0] data;
    logic [31:0] pattern;

    $display("step: reset values and access types");
    reset_dut();
    foreach (map[index]) begin
      expect_reg(map[index].offset, map[index].reset, {map[index].name, " reset value"});
    end

    foreach (unmapped[index]) begin
      read_reg(unmapped[index], data, 1);
      check_eq($sformatf("unmapped read 0x%03h", unmapped[index]), data, 0);
      write_reg(unmapped[index], 32'hFFFF_FFFF, 1);
    end

    foreach (map[index]) begin
      reg_desc_t desc;
      desc = map[index];
      if (desc.name.substr(0, 4) == "RING_") continue;
      case (desc.access)
        ACCESS_RO: begin
          write_reg(desc.offset, ~desc.reset, 1);
          expect_reg(desc.offset, desc.reset, {desc.name, " after a refused write"});
        end
        ACCESS_W1C: begin
          write_reg(desc.offset, 32'hFFFF_FFFF);
          expect_reg(desc.offset, 32'h0, {desc.name, " after writing ones"});
        end
        ACCESS_RW: begin
          write_reg(desc.offset, 32'hFFFF_FFFF);
          expect_reg(desc.offset, desc.mask, {desc.name, " all ones"});
          write_reg(desc.offset, 32'h0);
          expect_reg(desc.offset, 32'h0, {desc.name, " all zeros"});
          pattern = $urandom;
          write_reg(desc.offset, pattern);
          expect_reg(desc.offset, pattern & desc.mask, {desc.name, " pattern"});
          for (int strobe = 0; strobe < 15; strobe++) begin
            write_reg(desc.offset, ~pattern, 1, 4'(strobe));
          end
          expect_reg(desc.offset, pattern & desc.mask, {desc.name, " after partial strobes"});
        end
        ACCESS_WO: begin
          if (desc.offset == ADDR_CTRL) begin
            write_reg(desc.offset, 32'h0);
            write_reg(desc.offset, 32'hFFFF_FFFF, 1, 4'h7);
          end
        end
        default: ;
      endcase
    end

    write_reg(ADDR_JOB_PUSH, 32'h0, 1, 4'h3);
    write_reg(ADDR_REPORT_POP, 32'h0, 1, 4'h8);
    expect_reg(ADDR_ERROR, 32'h0, "after partial-strobe push and pop");
    if (abort_lengths.size() != 0) begin
      fail("an abort started during the access checks");
    end

    reset_dut();
    foreach (map[index]) begin
      expect_reg(map[index].offset, map[index].reset, {map[index].name, " after a second reset"});
    end
  endtask

  task automatic test_ring_registers();
    logic [31:0] accepted_sizes[] = '{32'h2000, 32'h1000, 32'h8000_0000, 32'h0001_2340};
    logic [31:0] refused_sizes[] = '{
        32'h0FC0,
        32'h8000_0040,
        32'h1010,
        32'h0,
        32'hFFFF_FFC0,
        32'h0000_1001
    };
    int unsigned restarts_before;
    int unsigned moves_before;

    $display("step: ring registers");
    reset_dut();
    manual_wrptr <= 32'h0000_1234;
    expect_reg(ADDR_RING_WRPTR, 32'h0000_1234);

    moves_before = rdptr_moves;
    write_reg(ADDR_RING_RDPTR, 32'd100);
    expect_reg(ADDR_RING_RDPTR, 32'd100);
    check_eq("read pointer moves after a new value", rdptr_moves - moves_before, 1);
    restarts_before = restarts;
    moves_before    = rdptr_moves;
    write_reg(ADDR_RING_BASE, 32'h8000_0040);
    expect_reg(ADDR_RING_BASE, 32'h8000_0040);
    expect_reg(ADDR_RING_RDPTR, 32'h0, "read pointer after a base write");
    check_eq("restart pulses after a base write", restarts - restarts_before, 1);
    check_eq("read pointer moves after a base write", rdptr_moves - moves_before, 1);
    moves_before = rdptr_moves;
    write_reg(ADDR_RING_BASE, 32'h8000_0040);
    expect_reg(ADDR_RING_RDPTR, 32'h0);
    check_eq("read pointer moves after a base write at 0", rdptr_moves - moves_before, 0);
    write_reg(ADDR_RING_BASE, 32'h8000_0020, 1);
    write_reg(ADDR_RING_BASE, 32'h0000_0001, 1);
    expect_reg(ADDR_RING_BASE, 32'h8000_0040, "base after refused writes");

    foreach (accepted_sizes[index]) begin
      write_reg(ADDR_RING_RDPTR, 32'd64);
      restarts_before = restarts;
      write_reg(ADDR_RING_SIZE, accepted_sizes[index]);
      expect_reg(ADDR_RING_SIZE, accepted_sizes[index]);
      expect_reg(ADDR_RING_RDPTR, 32'h0, "read pointer after a size write");
      check_eq("restart pulses after a size write", restarts - restarts_before, 1);
    end
    restarts_before = restarts;
    foreach (refused_sizes[index]) begin
      write_reg(ADDR_RING_SIZE, refused_sizes[index], 1);
    end
    expect_reg(ADDR_RING_SIZE, 32'h0001_2340, "size after refused writes");
    check_eq("restart pulses after refused writes", restarts - restarts_before, 0);

    write_reg(ADDR_RING_SIZE, 32'h1000);
    write_reg(ADDR_RING_RDPTR, 32'hFFF);
    write_reg(ADDR_RING_RDPTR, 32'h1000, 1);
    write_reg(ADDR_RING_RDPTR, 32'hFFFF_FFFF, 1);
    expect_reg(ADDR_RING_RDPTR, 32'hFFF);
    write_reg(ADDR_RING_RDPTR, 32'h800);
    expect_reg(ADDR_RING_RDPTR, 32'h800);
    moves_before = rdptr_moves;
    write_reg(ADDR_RING_RDPTR, 32'h800);
    write_reg(ADDR_RING_RDPTR, 32'h1000, 1);
    expect_reg(ADDR_RING_RDPTR, 32'h800);
    check_eq("read pointer moves after an unchanged value and a refused write",
             rdptr_moves - moves_before, 0);
    write_reg(ADDR_RING_RDPTR, 32'h801);
    expect_reg(ADDR_RING_RDPTR, 32'h801);
    check_eq("read pointer moves after a new value", rdptr_moves - moves_before, 1);
    write_reg(ADDR_RING_RDPTR, 32'h800);

    // configuration with a job allocated
    write_job(baseline_job());
    push();
    restarts_before = restarts;
    write_reg(ADDR_RING_BASE, 32'h0000_1000, 1);
    write_reg(ADDR_RING_SIZE, 32'h0000_2000, 1);
    write_reg(ADDR_RING_RDPTR, 32'h0000_0040);
    expect_reg(ADDR_RING_BASE, 32'h8000_0040, "base with a job allocated");
    expect_reg(ADDR_RING_SIZE, 32'h1000, "size with a job allocated");
    expect_reg(ADDR_RING_RDPTR, 32'h40, "read pointer with a job allocated");
    check_eq("restart pulses with a job allocated", restarts - restarts_before, 0);

    // configuration during an abort
    reset_dut();
    manual_idle <= 10'b11_1101_1111;
    write_reg(ADDR_CTRL, 32'h1);
    write_reg(ADDR_RING_BASE, 32'h0000_1000, 1);
    write_reg(ADDR_RING_SIZE, 32'h0000_2000, 1);
    write_reg(ADDR_RING_RDPTR, 32'h0000_0080);
    manual_idle <= ALL_IDLE;
    wait_abort_end();
    expect_reg(ADDR_RING_BASE, 32'h0, "base written during an abort");
    expect_reg(ADDR_RING_RDPTR, 32'h80, "read pointer written during an abort");
    write_reg(ADDR_RING_BASE, 32'h0000_1000);
  endtask

  task automatic test_push_checks();
    job_regs_t   job;
    int unsigned accepted;

    $display("step: push checks");
    reset_dut();
    write_job(baseline_job());
    push();
    expect_field(ADDR_STATUS, 0, 3, 1, "queue after a valid push");

    for (int rule = 0; rule < 30; rule++) begin
      string what;
      job = baseline_job();
      case (rule)
        0: begin
          job.width = 0;
          what      = "width 0";
        end
        1: begin
          job.width = 1919;
          what      = "odd width";
        end
        2: begin
          job.width         = MAX_WIDTH + 2;
          job.luma_stride   = 8192;
          job.chroma_stride = 8192;
          what              = "width above MAX_WIDTH";
        end
        3: begin
          job.height = 0;
          what       = "height 0";
        end
        4: begin
          job.height = 1081;
          what       = "odd height";
        end
        5: begin
          job.height = 4322;
          what       = "height above 4320";
        end
        6: begin
          job.luma_addr += 8;
          what = "luma address";
        end
        7: begin
          job.chroma_addr += 4;
          what = "chroma address";
        end
        8: begin
          job.luma_addr += 1;
          what = "luma address odd";
        end
        9: begin
          job.luma_stride = 2040;
          what            = "luma stride alignment";
        end
        10: begin
          job.chroma_stride = 2056;
          what              = "chroma stride alignment";
        end
        11: begin
          job.luma_stride = 1904;
          what            = "luma stride below width";
        end
        12: begin
          job.chroma_stride = 1904;
          what              = "chroma stride below width";
        end
        13: begin
          job.slice_mbs = 0;
          what          = "slice 0";
        end
        14: begin
          job.options = 32'h13 << 8;
          what        = "chroma offset -13";
        end
        15: begin
          job.options = 32'h0D << 8;
          what        = "chroma offset 13";
        end
        16: begin
          job.options = 32'h10 << 8;
          what        = "chroma offset -16";
        end
        17: begin
          job.options = 32'h0F << 8;
          what        = "chroma offset 15";
        end
        18: begin
          job.qp = 32'h0033_0034;
          what   = "qp 52";
        end
        19: begin
          job.qp = 32'h0033_003F;
          what   = "qp 63";
        end
        20: begin
          job.qp = 32'h0134_001E;
          what   = "rate control qp_max 52";
        end
        21: begin
          job.qp = 32'h011E_1F1E;
          what   = "rate control qp_min above qp_max";
        end
        22: begin
          job.byte_cap = 1;
          what         = "byte cap 1";
        end
        23: begin
          job.byte_cap = 32'(cap_floor(job_mbs(job), longint'(job.slice_mbs)) - 1);
          what         = "byte cap one below the floor";
        end
        24: begin
          job.width       = 1920;
          job.luma_stride = 1920 - 16;
          what            = "luma stride width-16";
        end
        25: begin
          job.height = 4321;
          what       = "odd height above 4320";
        end
        26: begin
          job.width         = MAX_WIDTH + 16;
          job.luma_stride   = 8192;
          job.chroma_stride = 8192;
          what              = "width MAX_WIDTH+16";
        end
        27: begin
          job.width         = 8190;
          job.luma_stride   = 8192;
          job.chroma_stride = 8192;
          what              = "width 8190";
        end
        28: begin
          job.slice_mbs = 32'h2_0000;
          what          = "slice beyond the field";
        end
        29: begin
          job.qp = 32'h0133_3F1E;
          what   = "rate control qp_min 63";
        end
        default: ;
      endcase
      write_job(job);
      push(1);
      expect_reg(ADDR_ERROR, 32'h1, {what, ": error bits"});
      expect_field(ADDR_STATUS, 0, 3, 1, {what, ": queue"});
      clear_sticky();
    end

    // values at the limits are accepted
    accepted = 0;
    for (int rule = 0; rule < 14; rule++) begin
      string what;
      if (accepted % 4 == 0) begin
        reset_dut();
      end
      job = baseline_job();
      case (rule)
        0: begin
          job.width         = MAX_WIDTH;
          job.height        = 16;
          job.luma_stride   = MAX_WIDTH;
          job.chroma_stride = MAX_WIDTH;
          what              = "width MAX_WIDTH";
        end
        1: begin
          job.height = 4320;
          what       = "height 4320";
        end
        2: begin
          job.width     = 2;
          job.height    = 2;
          job.slice_mbs = 1;
          what          = "2x2";
        end
        3: begin
          job.luma_stride   = 1920;
          job.chroma_stride = 1920;
          what              = "strides equal width";
        end
        4: begin
          job.options = 32'h14 << 8;
          what        = "chroma offset -12";
        end
        5: begin
          job.options = 32'h0C << 8;
          what        = "chroma offset 12";
        end
        6: begin
          job.qp = 32'h0000_3F33;
          what   = "qp 51, rate control off, min above max";
        end
        7: begin
          job.qp = 32'h0133_1E1E;
          what   = "rate control min equal max";
        end
        8: begin
          job.qp = 32'h0133_0033;
          what   = "rate control max 51";
        end
        9: begin
          job.slice_mbs = 32'h7FFF;
          what          = "slice above the frame";
        end
        10: begin
          job.luma_addr   = 32'hFFFF_FFF0;
          job.chroma_addr = 32'h0;
          what            = "addresses";
        end
        11: begin
          job.options     = 32'h0007_0001;
          job.target_bits = '1;
          what            = "options";
        end
        12: begin
          job.byte_cap = 32'(cap_floor(job_mbs(job), longint'(job.slice_mbs)));
          what         = "byte cap at the floor";
        end
        13: begin
          job.byte_cap = '1;
          what         = "byte cap 2^32 - 1";
        end
        default: ;
      endcase
      write_job(job);
      push();
      accepted++;
      expect_reg(ADDR_ERROR, 32'h0, {what, ": error bits"});
      expect_field(ADDR_STATUS, 0, 3, (accepted - 1) % 4 + 1, {what, ": queue"});
    end
  endtask

  typedef struct {
    int    level;
    int    width;
    int    height;
    int    slice_mbs;
    bit    refused;
    string what;
  } slice_case_t;

  // slice counts at and one beyond the level's limit
  task automatic test_slice_limit();
    slice_case_t cases[$];
    job_regs_t   job;

    $display("step: slice limit");
    cases = '{
        '{40, 1920, 1088, 60, 0, "level 4, 136 slices of 60"},
        '{40, 1920, 1088, 59, 1, "level 4, 139 slices"},
        '{41, 1920, 1088, 24, 0, "level 4.1, 340 slices of 24"},
        '{41, 1920, 1088, 23, 1, "level 4.1, 355 slices"},
        '{30, 1920, 1088, 23, 0, "level 3, 355 slices"},
        '{30, 1920, 1088, 22, 1, "level 3, 371 slices"},
        '{30, 64, 64, 2, 0, "level 3, 8 slices under the rate term"},
        '{30, 64, 64, 1, 1, "level 3, 16 slices over the rate term"},
        '{31, 320, 240, 30, 0, "level 3.1, 10 slices"},
        '{31, 320, 240, 29, 1, "level 3.1, 11 slices"},
        '{62, 1920, 1088, 3, 0, "level 6.2, 2720 slices"},
        '{62, 1920, 1088, 2, 1, "level 6.2, 4080 slices"},
        '{62, 1920, 1080, 1, 1, "level 6.2, one macroblock per slice"},
        '{22, 1920, 1088, 1, 0, "level 2.2 sets no limit"},
        '{0, 1920, 1088, 1, 0, "level_idc 0 is not a level"},
        '{51, 1920, 1080, 25, 0, "level 5.1, 327 slices"}
    };
    if (MAX_WIDTH >= 7680) begin
      cases.push_back('{51, 7680, 4320, 24, 0, "level 5.1, 7680x4320, 5400 slices"});
      cases.push_back('{51, 7680, 4320, 23, 1, "level 5.1, 7680x4320, 5635 slices"});
      cases.push_back('{62, 7680, 4320, 25, 0, "level 6.2, 7680x4320, 5184 slices"});
      cases.push_back('{62, 7680, 4320, 8, 1, "level 6.2, 7680x4320, 16200 slices"});
    end
    foreach (cases[index]) begin
      reset_dut();
      write_reg(ADDR_LEVEL_IDC, cases[index].level);
      job               = baseline_job();
      job.width         = cases[index].width;
      job.height        = cases[index].height;
      job.luma_stride   = (cases[index].width + 15) / 16 * 16;
      job.chroma_stride = job.luma_stride;
      job.slice_mbs     = cases[index].slice_mbs;
      write_job(job);
      push(cases[index].refused);
      expect_reg(ADDR_ERROR, cases[index].refused ? 32'h1 : 32'h0, {cases[index].what, ": error"});
      expect_field(ADDR_STATUS, 0, 3, cases[index].refused ? 0 : 1, {cases[index].what, ": queue"});
    end
  endtask

  typedef struct {
    int width;
    int height;
    int slice_mbs;
  } floor_case_t;

  // pushes at the floor and one byte below it, for frames shorter and longer than the lag
  task automatic test_cap_floor();
    floor_case_t cases[$];
    job_regs_t   job;

    $display("step: byte cap floor");
    cases = '{
        '{16, 16, 1},
        '{16, 16, 7},
        '{64, 32, 1},
        '{240, 16, 3},
        '{256, 16, 16},
        '{272, 16, 1},
        '{272, 16, 17},
        '{288, 32, 5},
        '{640, 480, 1},
        '{640, 480, 40},
        '{640, 480, 1200},
        '{1920, 1080, 1},
        '{1920, 1080, 120},
        '{1920, 1080, 8159},
        '{1920, 1080, 100000}
    };
    if (MAX_WIDTH >= 7680) begin
      cases.push_back('{7680, 4320, 1});
      cases.push_back('{7680, 4320, 480});
      cases.push_back('{7680, 4320, 129600});
    end
    reset_dut();
    write_reg(ADDR_LEVEL_IDC, 0);
    foreach (cases[index]) begin
      longint floor;
      string  what;
      job = baseline_job();
      job.width = cases[index].width;
      job.height = cases[index].height;
      job.luma_stride = (cases[index].width + 15) / 16 * 16;
      job.chroma_stride = job.luma_stride;
      job.slice_mbs = cases[index].slice_mbs;
      floor = cap_floor(job_mbs(job), longint'(job.slice_mbs));
      what = $sformatf("%0dx%0d, slices of %0d, floor %0d", job.width, job.height, job.slice_mbs,
                       floor);
      job.byte_cap = 32'(floor - 1);
      write_job(job);
      push(1);
      expect_reg(ADDR_ERROR, 32'h1, {what, ", one below: error"});
      clear_sticky();
      write_reg(ADDR_BYTE_CAP, 32'(floor));
      push();
      expect_reg(ADDR_ERROR, 32'h0, {what, ", at the floor: error"});
      expect_field(ADDR_STATUS, 0, 3, 1, {what, ": queue"});
      reset_dut();
      write_reg(ADDR_LEVEL_IDC, 0);
    end
  endtask

  task automatic test_job_entry();
    job_regs_t        job;
    job_t             entry;
    logic      [31:0] data;

    $display("step: job entries");
    reset_dut();
    write_reg(ADDR_LEVEL_IDC, 32'd51);
    job = '{
        luma_addr: 32'h1000_0000,
        chroma_addr: 32'h1100_0000,
        luma_stride: 2048,
        chroma_stride: 2064,
        width: 1920,
        height: 1080,
        slice_mbs: 120,
        qp: 32'h0128_051E,
        target_bits: 4_000_000,
        byte_cap: 0,
        options: 32'h0005_1D01
    };
    write_job(job);
    push();
    @(posedge clk);
    entry = jobs[0];
    check_eq("luma_addr", entry.luma_addr, 32'h1000_0000);
    check_eq("chroma_addr", entry.chroma_addr, 32'h1100_0000);
    check_eq("luma_stride", 32'(entry.luma_stride), 2048);
    check_eq("chroma_stride", 32'(entry.chroma_stride), 2064);
    check_eq("width", 32'(entry.width), 1920);
    check_eq("height", 32'(entry.height), 1080);
    check_eq("width_mbs", 32'(entry.width_mbs), 120);
    check_eq("height_mbs", 32'(entry.height_mbs), 68);
    check_eq("frame_mbs", 32'(entry.frame_mbs), 8160);
    check_eq("slice_mbs", 32'(entry.slice_mbs), 120);
    check_eq("rc_enable", 32'(entry.rc_enable), 1);
    check_eq("qp", 32'(entry.qp), 30);
    check_eq("qp_min", 32'(entry.qp_min), 5);
    check_eq("qp_max", 32'(entry.qp_max), 40);
    check_eq("target_bits", entry.target_bits, 4_000_000);
    check_eq("byte_cap", entry.byte_cap, 0);
    check_eq("chroma_qp_offset", 32'(int'(entry.chroma_qp_offset)), -3);
    check_eq("deblock_disable", 32'(entry.deblock_disable), 1);
    check_eq("aq_strength", 32'(entry.aq_strength), 5);
    check_eq("level_idc", 32'(entry.level_idc), 51);
    check_eq("idr_pic_id of the first job", 32'(entry.idr_pic_id), 0);

    // shadows keep their values
    read_reg(ADDR_SIZE, data);
    check_eq("size after a push", data, (32'd1080 << 16) | 32'd1920);

    write_reg(ADDR_SIZE, (32'd1078 << 16) | 32'd1918);
    write_reg(ADDR_LEVEL_IDC, 32'd42);
    push();
    @(posedge clk);
    check_eq("rounded width_mbs", 32'(jobs[1].width_mbs), 120);
    check_eq("rounded height_mbs", 32'(jobs[1].height_mbs), 68);
    check_eq("idr_pic_id of the second job", 32'(jobs[1].idr_pic_id), 1);
    check_eq("level_idc snapshot", 32'(jobs[1].level_idc), 42);
    check_eq("first entry unchanged", 32'(jobs[0].level_idc), 51);

    write_reg(ADDR_SIZE, (32'd16 << 16) | 32'd16);
    push();
    @(posedge clk);
    check_eq("16x16 frame_mbs", 32'(jobs[2].frame_mbs), 1);
    check_eq("idr_pic_id of the third job", 32'(jobs[2].idr_pic_id), 0);

    write_reg(ADDR_SIZE, (32'd18 << 16) | 32'd34);
    push();
    @(posedge clk);
    check_eq("34x18 width_mbs", 32'(jobs[3].width_mbs), 3);
    check_eq("34x18 height_mbs", 32'(jobs[3].height_mbs), 2);
    check_eq("34x18 frame_mbs", 32'(jobs[3].frame_mbs), 6);
    check_eq("idr_pic_id of the fourth job", 32'(jobs[3].idr_pic_id), 1);

    reset_dut();
    write_job(job);
    push();
    @(posedge clk);
    check_eq("idr_pic_id after reset", 32'(jobs[0].idr_pic_id), 0);
  endtask

  task automatic test_queue_and_reports();
    $display("step: queue, start order and reports");
    reset_dut();
    start_log.delete();
    write_job(baseline_job());
    for (int index = 0; index < 4; index++) begin
      push();
      expect_field(ADDR_STATUS, 0, 3, index + 1, "allocated");
    end
    push(1);
    expect_reg(ADDR_ERROR, 32'h2, "push to a full queue");
    clear_sticky();

    start_frames(4);
    foreach (start_log[index]) begin
      check_eq("started slot", 32'(start_log[index].job), index);
      check_eq("frame_seq", 32'(start_log[index].frame_seq), index);
    end
    expect_reg(ADDR_STATUS, 32'h0000_2044, "four frames active");
    expect_reg(ADDR_REPORT_INFO, 32'h0, "no report yet");
    pop(1);
    expect_reg(ADDR_ERROR, 32'h10, "pop with no report");
    clear_sticky();

    // a later report stays hidden behind an older job
    send_report(1, 32'h100, 32'h200, FRAME_COMPLETE);
    expect_reg(ADDR_REPORT_INFO, 32'h0, "report of slot 1 behind slot 0");
    expect_reg(ADDR_REPORT_OFFSET, 32'h0);
    expect_reg(ADDR_REPORT_BYTES, 32'h0);
    expect_reg(ADDR_STATUS, 32'h0000_2134, "one report waiting");
    expect_reg(ADDR_IRQ_STATUS, 32'h1, "frame done");

    send_report(0, 32'h0, 32'h100, FRAME_CAP_REACHED);
    expect_report(0, ST_CAP_REACHED, 32'h0, 32'h100, "slot 0");
    send_report(2, 32'h300, 32'h55, FRAME_COMPLETE);
    send_report(3, 32'h355, 32'h1000, FRAME_COMPLETE);
    expect_reg(ADDR_STATUS, 32'h0000_0404, "four reports waiting");

    // nothing is lost while the host is slow
    push(1);
    expect_reg(ADDR_ERROR, 32'h2, "push with four reports waiting");
    clear_sticky();
    expect_report(0, ST_CAP_REACHED, 32'h0, 32'h100, "slot 0 kept");

    // a push right behind the pop that frees its slot
    host.idle_min = 0;
    host.idle_max = 0;
    pop();
    push();
    expect_reg(ADDR_STATUS, 32'h0000_2304, "slot 0 reused");
    expect_report(1, ST_COMPLETE, 32'h100, 32'h200, "slot 1");
    pop();
    expect_report(2, ST_COMPLETE, 32'h300, 32'h55, "slot 2");
    pop();
    expect_report(3, ST_COMPLETE, 32'h355, 32'h1000, "slot 3");
    pop();
    expect_reg(ADDR_REPORT_INFO, 32'h0, "new job has no report");
    pop(1);
    clear_sticky();

    start_log.delete();
    start_frames(1);
    check_eq("slot after wrap", 32'(start_log[0].job), 0);
    check_eq("frame_seq after wrap", 32'(start_log[0].frame_seq), 0);
    send_report(0, 32'h1355, 32'h10, FRAME_COMPLETE);
    expect_report(0, ST_COMPLETE, 32'h1355, 32'h10, "wrapped slot 0");
    pop();
    expect_reg(ADDR_STATUS, 32'h0, "queue empty");
  endtask

  task automatic test_w1c_against_set();
    $display("step: clear against set in the same cycle");
    reset_dut();
    host.idle_min = 0;
    host.idle_max = 0;
    write_job(baseline_job());
    push();
    push();
    start_frames(2);
    send_report(0, 32'h0, 32'h40, FRAME_COMPLETE);
    expect_reg(ADDR_IRQ_STATUS, 32'h1);

    // the report of slot 1 lands in the access cycle of the clear
    fork
      write_reg(ADDR_IRQ_STATUS, 32'h1);
      begin
        @(posedge clk);
        send_report(1, 32'h40, 32'h40, FRAME_COMPLETE);
      end
    join
    expect_reg(ADDR_IRQ_STATUS, 32'h1, "frame done set against its clear");
    write_reg(ADDR_IRQ_STATUS, 32'h1);
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "frame done cleared");

    pop();
    pop();
    pop(1);
    expect_reg(ADDR_ERROR, 32'h10);

    // a read error lands in the access cycle of the error clear
    fork
      write_reg(ADDR_ERROR, 32'h1F);
      pulse_errors(1, 0, 1);
    join
    expect_reg(ADDR_ERROR, 32'h04, "read error set against its clear");
    wait_abort_end();

    fork
      write_reg(ADDR_IRQ_STATUS, 32'h2);
      pulse_errors(0, 1, 1);
    join
    expect_reg(ADDR_IRQ_STATUS, 32'h6, "irq error set against its clear");
    wait_abort_end();
    expect_reg(ADDR_ERROR, 32'h0C);
    write_reg(ADDR_ERROR, 32'h04);
    expect_reg(ADDR_ERROR, 32'h08, "one error bit cleared");
    if (model.w1c_races < 3) begin
      fail("clear against set not exercised");
    end
  endtask

  task automatic test_interrupt();
    $display("step: interrupt");
    reset_dut();
    write_job(baseline_job());
    push();
    start_frames(1);
    send_report(0, 32'h0, 32'h40, FRAME_COMPLETE);
    wait_cycles(3);
    check_eq("irq with enables off", 32'(irq), 0);

    write_reg(ADDR_IRQ_ENABLE, 32'h2);
    wait_cycles(3);
    check_eq("irq with another cause enabled", 32'(irq), 0);
    write_reg(ADDR_IRQ_ENABLE, 32'h1);
    wait_cycles(2);
    check_eq("irq with frame done enabled", 32'(irq), 1);
    write_reg(ADDR_IRQ_STATUS, 32'h1);
    wait_cycles(2);
    check_eq("irq after the clear", 32'(irq), 0);

    write_reg(ADDR_IRQ_ENABLE, 32'h7);
    pop();
    pop(1);
    wait_cycles(2);
    check_eq("irq on an error", 32'(irq), 1);
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
    wait_cycles(2);
    check_eq("irq with every enable off", 32'(irq), 0);
    write_reg(ADDR_IRQ_ENABLE, 32'h4);
    write_reg(ADDR_CTRL, 32'h1);
    wait_abort_end();
    wait_cycles(2);
    check_eq("irq on abort done", 32'(irq), 1);
    clear_sticky();
    wait_cycles(2);
    check_eq("irq after clearing everything", 32'(irq), 0);
  endtask

  task automatic test_abort_idle();
    logic [31:0] data;

    $display("step: abort while idle");
    reset_dut();
    abort_lengths.delete();
    write_reg(ADDR_CTRL, 32'h0);
    write_reg(ADDR_CTRL, 32'h2);
    wait_cycles(4);
    check_eq("aborts after writing 0", abort_lengths.size(), 0);

    host.idle_min = 0;
    host.idle_max = 0;
    write_reg(ADDR_CTRL, 32'h1);
    read_reg(ADDR_STATUS, data);
    check_eq("status during the abort", data, 32'h0000_3000);
    wait_abort_end();
    check_eq("aborts", abort_lengths.size(), 1);
    check_eq("abort length while idle", abort_lengths[0], 2);
    expect_reg(ADDR_IRQ_STATUS, 32'h4, "abort done only");
    expect_reg(ADDR_STATUS, 32'h0, "status after the abort");
    expect_reg(ADDR_REPORT_INFO, 32'h0, "no report from an empty queue");
  endtask

  task automatic test_abort_with_jobs();
    logic [31:0] data;

    $display("step: abort with started and queued jobs");
    reset_dut();
    abort_lengths.delete();
    manual_wrptr <= 32'h0000_0A40;
    write_job(baseline_job());
    push();
    push();
    push();
    start_frames(1);
    manual_idle <= 10'b11_1011_1111;
    write_reg(ADDR_CTRL, 32'h1);

    read_reg(ADDR_STATUS, data);
    check_eq("status during the abort", data, 32'h0000_3013);
    if (start_valid) begin
      fail("frame offered during an abort");
    end
    push(1);
    expect_reg(ADDR_ERROR, 32'h1, "push during an abort");
    send_report(0, 32'h0, 32'h999, FRAME_COMPLETE);
    write_reg(ADDR_CTRL, 32'h1);
    wait_cycles(20);
    if (!flush) begin
      fail("abort ended with a unit busy");
    end
    manual_idle <= ALL_IDLE;
    wait_abort_end();
    if (abort_lengths.size() != 1 || abort_lengths[0] < 20) begin
      fail("abort length");
    end

    expect_reg(ADDR_IRQ_STATUS, 32'h7, "frame done, error and abort done");
    expect_reg(ADDR_STATUS, 32'h0000_0303, "three reports");
    expect_report(0, ST_ABORTED, 32'h0A40, 0, "started job");
    pop();
    expect_report(1, ST_CANCELLED, 32'h0A40, 0, "queued job");
    pop();
    expect_report(2, ST_CANCELLED, 32'h0A40, 0, "second queued job");
    pop();
    clear_sticky();

    // the queue works normally afterwards
    start_log.delete();
    push();
    start_frames(1);
    check_eq("slot after the abort", 32'(start_log[0].job), 3);
    check_eq("frame_seq after the abort", 32'(start_log[0].frame_seq), 0);
    send_report(3, 32'h0A40, 32'h20, FRAME_COMPLETE);
    expect_report(3, ST_COMPLETE, 32'h0A40, 32'h20, "job after the abort");
    pop();

    // a report in the cycle of the abort request is kept
    push();
    push();
    start_frames(2);
    host.idle_min = 0;
    host.idle_max = 0;
    fork
      write_reg(ADDR_CTRL, 32'h1);
      begin
        @(posedge clk);
        send_report(0, 32'h0A60, 32'h30, FRAME_COMPLETE);
      end
    join
    wait_abort_end();
    expect_report(0, ST_COMPLETE, 32'h0A60, 32'h30, "report in the abort cycle");
    pop();
    expect_report(1, ST_ABORTED, 32'h0A40, 0, "frame in flight");
    pop();

    // a start in the cycle of the abort request counts as started
    push();
    fork
      write_reg(ADDR_CTRL, 32'h1);
      begin
        @(posedge clk);
        manual_start_ready <= 1'b1;
        @(posedge clk);
        manual_start_ready <= 1'b0;
      end
    join
    wait_abort_end();
    expect_report(2, ST_ABORTED, 32'h0A40, 0, "start in the abort cycle");
    pop();
    clear_sticky();
  endtask

  task automatic test_bus_errors();
    $display("step: bus errors");
    for (int kind = 0; kind < 5; kind++) begin
      logic [31:0] error_bits;
      logic [ 2:0] status;
      reset_dut();
      manual_wrptr <= 32'h0000_0100 * kind;
      write_job(baseline_job());
      push();
      push();
      start_frames(1);
      host.idle_min = 0;
      host.idle_max = 0;
      case (kind)
        0: begin
          pulse_errors(1, 0);
          error_bits = 32'h04;
          status     = ST_READ_ERROR;
        end
        1: begin
          pulse_errors(0, 1);
          error_bits = 32'h08;
          status     = ST_WRITE_ERROR;
        end
        2: begin
          pulse_errors(1, 1);
          error_bits = 32'h0C;
          status     = ST_READ_ERROR;
        end
        3: begin
          fork
            write_reg(ADDR_CTRL, 32'h1);
            pulse_errors(0, 1, 1);
          join
          error_bits = 32'h08;
          status     = ST_WRITE_ERROR;
        end
        default: begin
          manual_idle <= 10'b01_1111_1111;
          write_reg(ADDR_CTRL, 32'h1);
          pulse_errors(1, 0, 3);
          manual_idle <= ALL_IDLE;
          error_bits = 32'h04;
          status     = ST_ABORTED;
        end
      endcase
      wait_abort_end();
      expect_reg(ADDR_ERROR, error_bits, $sformatf("error bits, case %0d", kind));
      expect_reg(ADDR_IRQ_STATUS, 32'h7, $sformatf("interrupt causes, case %0d", kind));
      expect_report(0, status, 32'h0000_0100 * kind, 0, $sformatf("started job, case %0d", kind));
      pop();
      expect_report(1, ST_CANCELLED, 32'h0000_0100 * kind, 0, $sformatf("queued job, case %0d", kind
                    ));
      pop();
    end
  endtask

  task automatic test_abort_meets_push();
    $display("step: abort meets a push");
    reset_dut();
    manual_wrptr <= 32'h0;
    host.idle_min = 0;
    host.idle_max = 0;
    write_job(baseline_job());
    push();

    // error in the completing cycle, the push goes first
    fork
      push(0);
      pulse_errors(1, 0, 1 + PUSH_WAIT_STATES);
    join
    wait_abort_end();
    expect_reg(ADDR_ERROR, 32'h04, "push completed before the abort");
    expect_report(0, ST_CANCELLED, 32'h0, 0, "first job");
    pop();
    expect_report(1, ST_CANCELLED, 32'h0, 0, "job pushed as the abort began");
    pop();
    clear_sticky();

    // error in the last wait state, the push meets the abort and is refused
    fork
      push(1);
      pulse_errors(1, 0, PUSH_WAIT_STATES);
    join
    wait_abort_end();
    expect_reg(ADDR_ERROR, 32'h05, "push refused by the abort");
    expect_reg(ADDR_STATUS, 32'h0, "nothing queued");
    clear_sticky();
  endtask

  task automatic test_reset_mid_transfer();
    apb_result_t result;

    $display("step: reset in the middle of transfers");
    reset_dut();
    host.idle_min = 0;
    host.idle_max = 0;
    write_job(baseline_job());
    push();
    start_frames(1);
    send_report(0, 32'h0, 32'h40, FRAME_COMPLETE);
    fork
      host.write(ADDR_JOB_PUSH, 32'h0, result);
      begin
        @(posedge clk);
        reset_dut(3);
      end
    join
    if (!result.dropped) begin
      fail("push survived a reset in its wait state");
    end
    expect_reg(ADDR_STATUS, 32'h0, "status after reset");
    expect_reg(ADDR_REPORT_INFO, 32'h0, "report after reset");
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "interrupt causes after reset");
    expect_reg(ADDR_SIZE, 32'h0, "shadow after reset");

    fork
      host.read(ADDR_ID, result);
      reset_dut(2);
    join
    if (!result.dropped) begin
      fail("read survived a reset in its setup phase");
    end
    expect_reg(ADDR_ID, ID_VALUE, "read after a reset in setup");

    // reset during an abort
    manual_idle <= 10'b11_1111_1110;
    write_reg(ADDR_CTRL, 32'h1);
    wait_cycles(5);
    reset_dut();
    manual_idle <= ALL_IDLE;
    wait_cycles(1);
    check_eq("flush after reset", 32'(flush), 0);
    expect_reg(ADDR_STATUS, 32'h0, "status after a reset in an abort");
  endtask

  task automatic test_transfer_across_reset();
    apb_result_t result;

    $display("step: transfers held on the bus through a reset");
    reset_dut();
    host.idle_min = 0;
    host.idle_max = 0;
    wait_cycles(1);

    held_transfer(0, ADDR_ID, 32'h0, 3, 0, result);
    check_refused("read of ID across a reset", result);
    expect_reg(ADDR_ID, ID_VALUE, "read after the refused one");

    held_transfer(1, ADDR_IRQ_ENABLE, 32'h7, 3, 0, result);
    check_refused("write of IRQ_ENABLE across a reset", result);
    expect_reg(ADDR_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after the refused write");
    write_reg(ADDR_IRQ_ENABLE, 32'h5);
    expect_reg(ADDR_IRQ_ENABLE, 32'h5, "write after the refused one");

    held_transfer(0, ADDR_ID, 32'h0, 1, 0, result);
    check_refused("read of ID across a one-cycle reset", result);

    held_transfer(0, ADDR_ID, 32'h0, 3, 1, result);
    check_refused("read of ID with its setup phase in the last reset cycle", result);
    expect_reg(ADDR_ID, ID_VALUE, "read after the refused one");

    // a push or pop that went ahead would set an error bit, and an abort would raise o_flush
    held_transfer(1, ADDR_JOB_PUSH, 32'h0, 2, 0, result);
    check_refused("push across a reset", result);
    held_transfer(1, ADDR_JOB_PUSH, 32'h0, 2, 1, result);
    check_refused("push with its setup phase in the last reset cycle", result);
    held_transfer(1, ADDR_REPORT_POP, 32'h0, 2, 0, result);
    check_refused("pop across a reset", result);
    held_transfer(1, ADDR_CTRL, 32'h1, 2, 1, result);
    check_refused("abort with its setup phase in the last reset cycle", result);
    wait_cycles(3);
    check_eq("flush after a refused abort", 32'(flush), 0);
    expect_reg(ADDR_STATUS, 32'h0, "queue after the refused transfers");
    expect_reg(ADDR_ERROR, 32'h0, "error bits after the refused transfers");
    expect_reg(ADDR_IRQ_STATUS, 32'h0, "interrupt causes after the refused transfers");
    push(1);
    expect_reg(ADDR_ERROR, 32'h1, "push of the reset shadow job");
    clear_sticky();
  endtask

  task automatic test_idr_after_abort();
    $display("step: idr_pic_id after an abort");
    reset_dut();
    manual_wrptr <= 32'h0;
    write_job(baseline_job());

    // a whole, an aborted and a third job
    push();
    @(posedge clk);
    check_eq("idr_pic_id of the first job", 32'(jobs[0].idr_pic_id), 0);
    start_frames(1);
    send_report(0, 32'h0, 32'h40, FRAME_COMPLETE);
    pop();
    push();
    write_reg(ADDR_CTRL, 32'h1);
    wait_abort_end();
    expect_report(1, ST_CANCELLED, 32'h0, 0, "aborted job");
    pop();
    push();
    @(posedge clk);
    check_eq("idr_pic_id after an abort", 32'(jobs[2].idr_pic_id), 1);
    check_eq("idr_pic_id against the last whole frame", 32'(jobs[2].idr_pic_id),
             32'(!jobs[0].idr_pic_id));
    start_frames(1);
    send_report(2, 32'h40, 32'h40, FRAME_COMPLETE);
    pop();

    // a report dropped in the abort does not count
    push();
    push();
    start_frames(1);
    send_report(3, 32'h80, 32'h40, FRAME_CAP_REACHED);
    start_frames(1);
    manual_idle <= 10'b11_1111_1110;
    write_reg(ADDR_CTRL, 32'h1);
    send_report(0, 32'hC0, 32'h40, FRAME_COMPLETE);
    manual_idle <= ALL_IDLE;
    wait_abort_end();
    expect_report(3, ST_CAP_REACHED, 32'h80, 32'h40, "whole job before the abort");
    pop();
    expect_report(0, ST_ABORTED, 32'h0, 0, "job with a dropped report");
    pop();
    push();
    @(posedge clk);
    check_eq("idr_pic_id after a dropped report", 32'(jobs[1].idr_pic_id),
             32'(!jobs[3].idr_pic_id));
    write_reg(ADDR_CTRL, 32'h1);
    wait_abort_end();
    pop();

    // no whole frame since reset
    reset_dut();
    push(1);
    write_job(baseline_job());
    push();
    write_reg(ADDR_CTRL, 32'h1);
    wait_abort_end();
    pop();
    push();
    @(posedge clk);
    check_eq("idr_pic_id after an abort with no frame since reset", 32'(jobs[1].idr_pic_id), 0);
    push();
    @(posedge clk);
    check_eq("idr_pic_id of the next job", 32'(jobs[2].idr_pic_id), 1);
    clear_sticky();
  endtask

  task automatic test_errors_during_abort();
    $display("step: error responses during an abort");
    reset_dut();
    abort_lengths.delete();
    manual_wrptr <= 32'h0;
    host.idle_min = 0;
    host.idle_max = 0;
    write_job(baseline_job());
    push();
    push();
    start_frames(1);
    manual_idle <= 10'b01_1111_1111;

    // the first read error starts the abort, later ones and write errors only set their bits
    pulse_errors(1, 0);
    repeat (3) pulse_errors(1, 0);
    clear_sticky();
    expect_reg(ADDR_ERROR, 32'h0, "error bits cleared in the abort");
    pulse_errors(0, 1);
    expect_reg(ADDR_ERROR, 32'h08, "write error in an abort started by a read error");
    expect_reg(ADDR_IRQ_STATUS, 32'h2, "interrupt cause of the write error");
    clear_sticky();
    manual_read_error  <= 1'b1;
    manual_write_error <= 1'b1;
    repeat (4) @(posedge clk);
    manual_read_error  <= 1'b0;
    manual_write_error <= 1'b0;
    @(posedge clk);
    expect_reg(ADDR_ERROR, 32'h0C, "errors held high in the abort");
    write_reg(ADDR_ERROR, 32'h0C);
    write_reg(ADDR_IRQ_STATUS, 32'h2);
    fork
      write_reg(ADDR_IRQ_STATUS, 32'h2);
      pulse_errors(1, 0, 1);
    join
    expect_reg(ADDR_ERROR, 32'h04, "read error against the clear of its cause");
    expect_reg(ADDR_IRQ_STATUS, 32'h2, "error cause set against its clear");

    manual_idle <= ALL_IDLE;
    wait_abort_end();
    check_eq("aborts", abort_lengths.size(), 1);
    expect_reg(ADDR_IRQ_STATUS, 32'h7, "interrupt causes after the abort");
    expect_report(0, ST_READ_ERROR, 32'h0, 0, "started job");
    pop();
    expect_report(1, ST_CANCELLED, 32'h0, 0, "queued job");
    pop();

    // a write error in the last cycle of a requested abort
    clear_sticky();
    push();
    start_frames(1);
    manual_idle <= 10'b11_1111_1011;
    write_reg(ADDR_CTRL, 32'h1);
    manual_idle <= ALL_IDLE;
    pulse_errors(0, 1, 1);
    wait_abort_end();
    wait_cycles(3);
    check_eq("aborts", abort_lengths.size(), 2);
    expect_reg(ADDR_ERROR, 32'h08, "write error as the abort ends");
    expect_reg(ADDR_IRQ_STATUS, 32'h7, "causes of an abort with a late error");
    expect_report(2, ST_ABORTED, 32'h0, 0, "job of the requested abort");
    pop();
    clear_sticky();
  endtask

  // random traffic against the model
  function automatic job_regs_t random_job();
    job_regs_t   job;
    int unsigned width;
    int unsigned height;
    width = 2 * $urandom_range(1, MAX_WIDTH / 2);
    height = 2 * $urandom_range(1, 544);
    job.width = width;
    job.height = height;
    job.luma_addr = $urandom & 32'hFFFF_FFF0;
    job.chroma_addr = $urandom & 32'hFFFF_FFF0;
    job.luma_stride = ((width + 15) & ~15) + 16 * $urandom_range(0, 8);
    job.chroma_stride = ((width + 15) & ~15) + 16 * $urandom_range(0, 8);
    job.slice_mbs = $urandom_range(1, 32767);
    job.qp = $urandom_range(0, 51) | ($urandom_range(0, 25) << 8) | ($urandom_range(26, 51) << 16) |
        ($urandom_range(0, 1) << 24);
    job.target_bits = $urandom;
    job.byte_cap = 0;
    job.options = $urandom_range(0, 1) | (5'($urandom_range(0, 24) - 12) << 8) |
        ($urandom_range(0, 7) << 16);

    // one field out of range now and then
    case ($urandom_range(
        0, 19
    ))
      0: job.width = 0;
      1: job.height += 1;
      2: job.luma_stride = width - 2;
      3: job.chroma_addr += 8;
      4: job.slice_mbs = 0;
      5: job.qp = 32'h34;
      6: job.byte_cap = $urandom_range(1, 1000);
      7: job.options = 32'h13 << 8;
      8:
      job.byte_cap =
          32'(cap_floor(job_mbs(job), longint'(job.slice_mbs)) - 1 + $urandom_range(0, 2));
      9: job.byte_cap = $urandom;
      default: ;
    endcase
    return job;
  endfunction

  task automatic random_access();
    apb_result_t        result;
    logic        [11:0] addr;
    logic        [31:0] data;
    int unsigned        pick;

    pick = $urandom_range(0, 99);
    if (pick < 20) begin
      addr = map[$urandom_range(0, map.size()-1)].offset;
      host.read(addr, result);
    end else if (pick < 30) begin
      write_job(random_job());
    end else if (pick < 45) begin
      host.write(ADDR_JOB_PUSH, $urandom, result);
    end else if (pick < 60) begin
      host.read(ADDR_REPORT_INFO, result);
      if (result.data[0] || $urandom_range(0, 4) == 0) begin
        host.write(ADDR_REPORT_POP, $urandom, result);
      end
    end else if (pick < 66) begin
      host.write($urandom_range(0, 1) ? ADDR_IRQ_STATUS : ADDR_ERROR, $urandom, result);
    end else if (pick < 70) begin
      addr = pick[0] ? ADDR_IRQ_ENABLE : (pick[1] ? ADDR_CLK_FORCE : ADDR_LEVEL_IDC);
      host.write(addr, $urandom, result);
    end else if (pick < 76) begin
      case ($urandom_range(
          0, 2
      ))
        0: host.write(ADDR_RING_RDPTR, $urandom_range(0, 32'h2000), result);
        1:
        host.write(ADDR_RING_BASE, $urandom & 32'hFFFF_FFC0 | ($urandom_range(0, 7) == 0), result);
        default: host.write(ADDR_RING_SIZE, 32'h1000 << $urandom_range(0, 3), result);
      endcase
    end else if (pick < 78) begin
      host.write(ADDR_CTRL, $urandom, result);
    end else if (pick < 84) begin
      addr = ($urandom_range(0, 1) ? 12'h0C0 : map[$urandom_range(0, map.size()-1)].offset) |
          12'($urandom_range(0, 3));
      host.write(addr, $urandom, result, 4'($urandom));
    end else if (pick < 85) begin
      reset_dut($urandom_range(1, 4));
      wait_cycles(1);
    end else if (pick < 86) begin
      held_transfer(1'($urandom_range(0, 1)), map[$urandom_range(0, map.size()-1)].offset, $urandom,
                    $urandom_range(1, 4), 1'($urandom_range(0, 1)), result);
      wait_cycles(1);
    end else if (pick < 87) begin
      fork
        host.write($urandom_range(0, 1) ? ADDR_JOB_PUSH : ADDR_LUMA_ADDR, 32'h0, result);
        begin
          repeat ($urandom_range(0, 3)) @(posedge clk);
          reset_dut(2);
        end
      join
      wait_cycles(1);
    end else begin
      wait_cycles($urandom_range(1, 30));
    end
  endtask

  task automatic test_random_traffic();
    $display("step: random traffic, %0d host operations", RANDOM_OPS);
    reset_dut();
    auto_units    = 1'b1;
    host.idle_min = 0;
    host.idle_max = 3;
    write_reg(ADDR_IRQ_ENABLE, 32'h7);
    for (int op = 0; op < RANDOM_OPS; op++) begin
      random_access();
    end
    wait_cycles(50);
    reset_dut();
    auto_units = 1'b0;

    if (model.pushes < 100 || model.reports < 50 || model.aborts < 5 || model.abort_reports < 5
        || model.refused_pushes < 20 || model.resets < 5 || model.pops < 100) begin
      fail("random traffic reached too few events");
    end
  endtask

  task automatic test_max_frame();
    job_regs_t job;

    $display("step: largest frame");
    reset_dut();
    job               = baseline_job();
    job.width         = MAX_WIDTH;
    job.height        = 4320;
    job.luma_stride   = MAX_WIDTH;
    job.chroma_stride = MAX_WIDTH;
    job.slice_mbs     = (MAX_WIDTH / 16) * 270;
    write_job(job);
    push();
    @(posedge clk);
    expect_reg(ADDR_SLICE_MBS, (MAX_WIDTH / 16) * 270, "slice of a whole frame");
    check_eq("width_mbs", 32'(jobs[0].width_mbs), MAX_WIDTH / 16);
    check_eq("height_mbs", 32'(jobs[0].height_mbs), 270);
    check_eq("frame_mbs", 32'(jobs[0].frame_mbs), (MAX_WIDTH / 16) * 270);
    check_eq("slice_mbs", 32'(jobs[0].slice_mbs), (MAX_WIDTH / 16) * 270);

    write_reg(ADDR_SLICE_MBS, 32'h8000);
    push();
    @(posedge clk);
    check_eq("slice_mbs 0x8000", 32'(jobs[1].slice_mbs), 32'h8000);
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 32'd7321;
    end
    void'($urandom(seed));
    build_map();
    host = new(apb);
    host.release_bus();
    auto_units          = 1'b0;
    manual_start_ready  = 1'b0;
    manual_idle         = ALL_IDLE;
    manual_read_error   = 1'b0;
    manual_write_error  = 1'b0;
    manual_report_valid = 1'b0;
    manual_report       = '0;
    manual_wrptr        = '0;
    rst_n               = 1'b0;
    errors              = 0;
    cycle               = 0;
    restarts            = 0;
    other_percent       = 20;
    other_cycles        = 0;

    if ($test$plusargs("max_frame")) begin
      test_max_frame();
    end else begin
      test_first_cycle_after_reset();
      test_reset_values_and_access();
      test_ring_registers();
      test_push_checks();
      test_slice_limit();
      test_cap_floor();
      test_job_entry();
      test_queue_and_reports();
      test_w1c_against_set();
      test_interrupt();
      test_abort_idle();
      test_abort_with_jobs();
      test_bus_errors();
      test_abort_meets_push();
      test_reset_mid_transfer();
      test_transfer_across_reset();
      test_idr_after_abort();
      test_errors_during_abort();
      test_random_traffic();
      if (other_cycles < 1000) begin
        fail($sformatf("only %0d cycles of PENABLE from other completers", other_cycles));
      end
    end

    model.summary();
    if (errors != 0 || model.errors != 0) begin
      $display("TEST FAILED: %0d check errors, %0d model errors", errors, model.errors);
      $fatal(1, "tb_regs failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
