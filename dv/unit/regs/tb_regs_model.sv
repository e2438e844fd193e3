module tb_regs_model
  import alr_pkg::*;
  import tb_regs_cap_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 7680
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic          [APB_ADDR_W-1:0] paddr,
    input logic          [APB_DATA_W-1:0] pwdata,
    input logic          [           3:0] pstrb,
    input logic          [APB_DATA_W-1:0] prdata,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           irq,
    input job_t          [ JOB_SLOTS-1:0] jobs,
    input logic                           start_valid,
    input logic                           start_ready,
    input frame_tag_t                     start_frame,
    input logic                           flush,
    input logic          [UNIT_COUNT-1:0] unit_idle,
    input logic          [UNIT_COUNT-1:0] clk_force,
    input logic                           read_error,
    input logic                           write_error,
    input logic                           report_valid,
    input frame_report_t                  report,
    input logic          [    ADDR_W-1:0] ring_base,
    input logic          [          31:0] ring_size,
    input logic          [          31:0] ring_rdptr,
    input logic                           ring_rdptr_moved,
    input logic                           ring_restart,
    input logic          [          31:0] ring_wrptr
);

  localparam int PUSH_WAIT_STATES = 7;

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
  localparam int unsigned SLOTS = 4;

  typedef struct {
    bit          allocated;
    bit          started;
    bit          reported;
    job_t        job;
    logic [31:0] offset;
    logic [31:0] bytes;
    logic [2:0]  status;
  } slot_t;

  // model state
  bit                 valid;
  bit                 in_reset;
  // STATUS.BUSY sees the idle flags of the cycle before
  bit                 units_idle_last;
  logic        [31:0] rw              [logic   [11:0]];
  logic        [31:0] rw_mask         [logic   [11:0]];
  logic        [31:0] rw_reset        [logic   [11:0]];
  slot_t              slot            [SLOTS];
  int unsigned        push_ptr;
  int unsigned        pop_ptr;
  int unsigned        count;
  logic        [ 1:0] frame_seq;
  bit                 idr;
  bit                 idr_reported;
  logic        [ 2:0] irq_status;
  logic        [ 4:0] error_bits;
  bit                 irq_out;
  bit                 restart;
  bit                 rdptr_moved;
  bit                 aborting;
  int unsigned        abort_age;
  logic        [ 2:0] abort_status;
  int unsigned        access_cycles;
  // setup phase of the transfer on the bus seen out of reset
  bit                 setup_seen;

  // event counts
  int unsigned        errors;
  int unsigned        transfers;
  int unsigned        stray_transfers;
  int unsigned        pushes;
  int unsigned        refused_pushes;
  int unsigned        reports;
  int unsigned        pops;
  int unsigned        aborts;
  int unsigned        abort_reports;
  int unsigned        w1c_races;
  int unsigned        resets;

  initial begin
    rw_reset = '{
        ADDR_CLK_FORCE: 32'h0,
        ADDR_IRQ_ENABLE: 32'h0,
        ADDR_LEVEL_IDC: 32'h3E,
        ADDR_RING_BASE: 32'h0,
        ADDR_RING_SIZE: 32'h1000,
        ADDR_RING_RDPTR: 32'h0,
        ADDR_LUMA_ADDR: 32'h0,
        ADDR_CHROMA_ADDR: 32'h0,
        ADDR_LUMA_STRIDE: 32'h0,
        ADDR_CHROMA_STRIDE: 32'h0,
        ADDR_SIZE: 32'h0,
        ADDR_SLICE_MBS: 32'h0,
        ADDR_QP: 32'h0033_001A,
        ADDR_TARGET_BITS: 32'h0,
        ADDR_BYTE_CAP: 32'h0,
        ADDR_OPTIONS: 32'h0
    };
    rw_mask = '{
        ADDR_CLK_FORCE: 32'h3FF,
        ADDR_IRQ_ENABLE: 32'h7,
        ADDR_LEVEL_IDC: 32'hFF,
        ADDR_RING_BASE: 32'hFFFF_FFFF,
        ADDR_RING_SIZE: 32'hFFFF_FFFF,
        ADDR_RING_RDPTR: 32'hFFFF_FFFF,
        ADDR_LUMA_ADDR: 32'hFFFF_FFFF,
        ADDR_CHROMA_ADDR: 32'hFFFF_FFFF,
        ADDR_LUMA_STRIDE: 32'hFFFF,
        ADDR_CHROMA_STRIDE: 32'hFFFF,
        ADDR_SIZE: 32'h1FFF_1FFF,
        ADDR_SLICE_MBS: 32'h1_FFFF,
        ADDR_QP: 32'h013F_3F3F,
        ADDR_TARGET_BITS: 32'hFFFF_FFFF,
        ADDR_BYTE_CAP: 32'hFFFF_FFFF,
        ADDR_OPTIONS: 32'h0007_1F01
    };
    valid = 0;
  end

  function automatic void mismatch(string what);
    errors++;
    $error("model: %s", what);
  endfunction

  function automatic void reset_state();
    rw              = rw_reset;
    units_idle_last = 1;
    foreach (slot[index]) begin
      slot[index].allocated = 0;
      slot[index].started   = 0;
      slot[index].reported  = 0;
    end
    push_ptr      = 0;
    pop_ptr       = 0;
    count         = 0;
    frame_seq     = 0;
    idr           = 0;
    idr_reported  = 1;
    irq_status    = 0;
    error_bits    = 0;
    irq_out       = 0;
    restart       = 0;
    rdptr_moved   = 0;
    aborting      = 0;
    abort_age     = 0;
    abort_status  = 3'd2;
    access_cycles = 0;
    setup_seen    = 0;
  endfunction

  // shadow fields
  function automatic int unsigned width();
    return rw[ADDR_SIZE][12:0];
  endfunction

  function automatic int unsigned height();
    return rw[ADDR_SIZE][28:16];
  endfunction

  function automatic int chroma_offset();
    return int'($signed(rw[ADDR_OPTIONS][12:8]));
  endfunction

  function automatic bit job_invalid();
    logic [31:0] qp;
    qp = rw[ADDR_QP];
    if (width() == 0 || width() % 2 == 1 || width() > MAX_WIDTH) return 1;
    if (height() == 0 || height() % 2 == 1 || height() > 4320) return 1;
    if (rw[ADDR_LUMA_ADDR] % 16 != 0 || rw[ADDR_CHROMA_ADDR] % 16 != 0) return 1;
    if (rw[ADDR_LUMA_STRIDE] % 16 != 0 || rw[ADDR_CHROMA_STRIDE] % 16 != 0) return 1;
    if (rw[ADDR_LUMA_STRIDE] < width() || rw[ADDR_CHROMA_STRIDE] < width()) return 1;
    if (rw[ADDR_SLICE_MBS] == 0) return 1;
    if (chroma_offset() < -12 || chroma_offset() > 12) return 1;
    if (qp[5:0] > 51) return 1;
    if (qp[24] && (qp[21:16] > 51 || qp[13:8] > qp[21:16])) return 1;
    if (rw[ADDR_BYTE_CAP] != 0 && longint'(rw[ADDR_BYTE_CAP]) < cap_floor(
            frame_mbs(), longint'(rw[ADDR_SLICE_MBS])
        )) begin
      return 1;
    end
    if (too_many_slices()) return 1;
    return 0;
  endfunction

  function automatic longint frame_mbs();
    return longint'((width() + 15) / 16) * longint'((height() + 15) / 16);
  endfunction

  // MaxMBPS and SliceRate of the level (Tables A-1 and A-4), 0 where the level sets no limit
  function automatic void level_limits(input logic [7:0] level, output longint max_mbps,
                                       output longint slice_rate);
    max_mbps   = 0;
    slice_rate = 0;
    case (level)
      30: begin
        max_mbps   = 40500;
        slice_rate = 22;
      end
      31: begin
        max_mbps   = 108000;
        slice_rate = 60;
      end
      32: begin
        max_mbps   = 216000;
        slice_rate = 60;
      end
      40: begin
        max_mbps   = 245760;
        slice_rate = 60;
      end
      41: begin
        max_mbps   = 245760;
        slice_rate = 24;
      end
      42: begin
        max_mbps   = 522240;
        slice_rate = 24;
      end
      50: begin
        max_mbps   = 589824;
        slice_rate = 24;
      end
      51: begin
        max_mbps   = 983040;
        slice_rate = 24;
      end
      52: begin
        max_mbps   = 2073600;
        slice_rate = 24;
      end
      60: begin
        max_mbps   = 4177920;
        slice_rate = 24;
      end
      61: begin
        max_mbps   = 8355840;
        slice_rate = 24;
      end
      62: begin
        max_mbps   = 16711680;
        slice_rate = 24;
      end
      default: ;
    endcase
  endfunction

  // slices * SliceRate may not exceed Max(frame macroblocks, MaxMBPS / 172)
  function automatic bit too_many_slices();
    longint frame_mbs;
    longint slices;
    longint max_mbps;
    longint slice_rate;
    longint budget;
    level_limits(rw[ADDR_LEVEL_IDC][7:0], max_mbps, slice_rate);
    if (slice_rate == 0 || rw[ADDR_SLICE_MBS] == 0) return 0;
    frame_mbs = longint'((width() + 15) / 16) * longint'((height() + 15) / 16);
    slices    = (frame_mbs + longint'(rw[ADDR_SLICE_MBS]) - 1) / longint'(rw[ADDR_SLICE_MBS]);
    budget    = (172 * frame_mbs > max_mbps) ? 172 * frame_mbs : max_mbps;
    return 172 * slices * slice_rate > budget;
  endfunction

  function automatic job_t expected_job();
    job_t        job;
    int unsigned width_mbs;
    int unsigned height_mbs;
    width_mbs            = (width() + 15) / 16;
    height_mbs           = (height() + 15) / 16;
    job                  = '0;
    job.luma_addr        = rw[ADDR_LUMA_ADDR];
    job.chroma_addr      = rw[ADDR_CHROMA_ADDR];
    job.luma_stride      = rw[ADDR_LUMA_STRIDE][15:0];
    job.chroma_stride    = rw[ADDR_CHROMA_STRIDE][15:0];
    job.width            = DIM_W'(width());
    job.height           = DIM_W'(height());
    job.width_mbs        = MB_X_W'(width_mbs);
    job.height_mbs       = MB_Y_W'(height_mbs);
    job.frame_mbs        = MB_ADDR_W'(width_mbs * height_mbs);
    job.slice_mbs        = MB_ADDR_W'(rw[ADDR_SLICE_MBS]);
    job.rc_enable        = rw[ADDR_QP][24];
    job.qp               = rw[ADDR_QP][5:0];
    job.qp_min           = rw[ADDR_QP][13:8];
    job.qp_max           = rw[ADDR_QP][21:16];
    job.target_bits      = rw[ADDR_TARGET_BITS];
    job.byte_cap         = rw[ADDR_BYTE_CAP];
    job.chroma_qp_offset = rw[ADDR_OPTIONS][12:8];
    job.deblock_disable  = rw[ADDR_OPTIONS][0];
    job.aq_strength      = rw[ADDR_OPTIONS][18:16];
    job.level_idc        = rw[ADDR_LEVEL_IDC][7:0];
    job.idr_pic_id       = idr;
    if (width_mbs * height_mbs >= (1 << MB_ADDR_W) || rw[ADDR_SLICE_MBS] >= (1 << MB_ADDR_W)) begin
      mismatch($sformatf(
               "job %0dx%0d slice %0d does not fit the %0d-bit entry fields",
               width(),
               height(),
               rw[ADDR_SLICE_MBS],
               MB_ADDR_W
               ));
    end
    return job;
  endfunction

  // queue views
  function automatic bit head_valid();
    return slot[pop_ptr].allocated && slot[pop_ptr].reported;
  endfunction

  function automatic int next_start();
    for (int index = 0; index < count; index++) begin
      int unsigned id;
      id = (pop_ptr + index) % SLOTS;
      if (!slot[id].started && !slot[id].reported) begin
        return id;
      end
    end
    return -1;
  endfunction

  function automatic logic [31:0] status_word();
    int unsigned active;
    int unsigned waiting;
    bit          pending;
    active  = 0;
    waiting = 0;
    pending = 0;
    foreach (slot[index]) begin
      if (slot[index].allocated && slot[index].started && !slot[index].reported) active++;
      if (slot[index].allocated && slot[index].reported) waiting++;
      if (slot[index].allocated && !slot[index].reported) pending = 1;
    end
    return (32'(pending || aborting || !units_idle_last) << 13) | (32'(aborting) << 12)
        | (waiting << 8) | (active << 4) | count;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    return rw_reset.exists(addr) || addr inside
        {ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_ERROR, ADDR_RING_WRPTR,
         ADDR_JOB_PUSH, ADDR_REPORT_INFO, ADDR_REPORT_OFFSET, ADDR_REPORT_BYTES, ADDR_REPORT_POP};
  endfunction

  function automatic bit read_only(logic [11:0] addr);
    return addr inside {ADDR_ID, ADDR_STATUS, ADDR_RING_WRPTR, ADDR_REPORT_INFO,
        ADDR_REPORT_OFFSET, ADDR_REPORT_BYTES};
  endfunction

  function automatic logic [31:0] read_value(logic [11:0] addr);
    case (addr)
      ADDR_ID: return 32'h414C_5201;
      ADDR_STATUS: return status_word();
      ADDR_IRQ_STATUS: return 32'(irq_status);
      ADDR_ERROR: return 32'(error_bits);
      ADDR_RING_WRPTR: return ring_wrptr;
      ADDR_REPORT_INFO:
      return head_valid() ? ((32'(slot[pop_ptr].status) << 8) | (pop_ptr << 4) | 1) : 0;
      ADDR_REPORT_OFFSET: return head_valid() ? slot[pop_ptr].offset : 0;
      ADDR_REPORT_BYTES: return head_valid() ? slot[pop_ptr].bytes : 0;
      default: return rw.exists(addr) ? rw[addr] : 0;
    endcase
  endfunction

  function automatic bit refused(bit write, logic [11:0] addr, logic [31:0] data,
                                 logic [3:0] strobe);
    if (!mapped(addr)) return 1;
    if (!write) return 0;
    if (read_only(addr)) return 1;
    if (strobe != 4'hf) return 1;
    case (addr)
      ADDR_RING_BASE: return data % 64 != 0 || count != 0 || aborting;
      ADDR_RING_SIZE:
      return data % 64 != 0 || data < 4096 || data > 32'h8000_0000 || count != 0 || aborting;
      ADDR_RING_RDPTR: return data >= rw[ADDR_RING_SIZE];
      ADDR_JOB_PUSH: return job_invalid() || aborting || count == SLOTS;
      ADDR_REPORT_POP: return !head_valid();
      default: return 0;
    endcase
  endfunction

  // compare, then advance, on every rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (pready) mismatch("pready high in reset");
      if (!in_reset) resets++;
      in_reset = 1;
      reset_state();
      valid = 1;
    end else if (valid) begin
      in_reset = 0;
      compare();
      advance();
      units_idle_last = (unit_idle == '1);
    end
  end

  function automatic void compare();
    int next;
    bit expect_ready;

    if (flush !== aborting) mismatch($sformatf("o_flush %0b, expected %0b", flush, aborting));
    if (irq !== irq_out) mismatch($sformatf("o_irq %0b, expected %0b", irq, irq_out));
    if (clk_force !== rw[ADDR_CLK_FORCE][9:0]) mismatch("o_clk_force");
    if (ring_base !== rw[ADDR_RING_BASE]) mismatch("o_ring_base");
    if (ring_size !== rw[ADDR_RING_SIZE]) mismatch("o_ring_size");
    if (ring_rdptr !== rw[ADDR_RING_RDPTR]) mismatch("o_ring_rdptr");
    if (ring_restart !== restart) mismatch($sformatf("o_ring_restart %0b", ring_restart));
    if (ring_rdptr_moved !== rdptr_moved) begin
      mismatch($sformatf("o_ring_rdptr_moved %0b, expected %0b", ring_rdptr_moved, rdptr_moved));
    end

    next = aborting ? -1 : next_start();
    if (start_valid !== (next >= 0)) begin
      mismatch($sformatf("o_start_valid %0b, expected %0b", start_valid, next >= 0));
    end else if (next >= 0 && (start_frame.job !== JOB_W'(next)
                               || start_frame.frame_seq !== frame_seq)) begin
      mismatch($sformatf(
               "start frame slot %0d seq %0d, expected slot %0d seq %0d",
               start_frame.job,
               start_frame.frame_seq,
               next,
               frame_seq
               ));
    end

    foreach (slot[index]) begin
      if (slot[index].allocated && jobs[index] !== slot[index].job) begin
        mismatch($sformatf("job entry %0d: %p, expected %p", index, jobs[index], slot[index].job));
      end
    end

    // an access phase whose setup phase was not seen is refused after one wait state
    if (psel && penable) begin
      expect_ready = setup_seen ? !(pwrite && paddr == ADDR_JOB_PUSH
          && access_cycles < PUSH_WAIT_STATES) : access_cycles >= 1;
      if (pready !== expect_ready) begin
        mismatch($sformatf("pready %0b in access cycle %0d of 0x%03h", pready, access_cycles, paddr
                 ));
      end
      if (pready) begin
        logic [31:0] expected_data;
        bit          expected_error;
        expected_error = !setup_seen || refused(pwrite, paddr, pwdata, pstrb);
        expected_data  = (pwrite || expected_error) ? 0 : read_value(paddr);
        if (pslverr !== expected_error) begin
          mismatch($sformatf(
                   "pslverr %0b on %s 0x%03h data 0x%08h strobe %h",
                   pslverr,
                   pwrite ? "write" : "read",
                   paddr,
                   pwdata,
                   pstrb
                   ));
        end
        if (prdata !== expected_data) begin
          mismatch($sformatf(
                   "prdata 0x%08h from 0x%03h, expected 0x%08h", prdata, paddr, expected_data));
        end
      end
    end else if (pready) begin
      mismatch("pready outside an access phase");
    end
  endfunction

  function automatic void advance();
    bit                 complete;
    bit                 write_ok;
    bit                 push_try;
    bit                 pop_try;
    bit                 push_ok;
    bit                 pop_ok;
    bit                 abort_request;
    bit                 abort_start;
    bit                 abort_end;
    bit                 start_fire;
    bit                 report_take;
    bit                 filled;
    logic        [ 2:0] irq_set;
    logic        [ 2:0] irq_clear;
    logic        [ 4:0] error_set;
    logic        [ 4:0] error_clear;
    int                 next;
    logic        [11:0] addr;
    logic        [31:0] rdptr_before;
    int unsigned        report_job;

    addr = paddr;
    complete = psel && penable && pready && setup_seen;
    write_ok = complete && pwrite && !refused(1, addr, pwdata, pstrb);
    push_try = complete && pwrite && pstrb == 4'hf && addr == ADDR_JOB_PUSH;
    pop_try = complete && pwrite && pstrb == 4'hf && addr == ADDR_REPORT_POP;
    push_ok = write_ok && addr == ADDR_JOB_PUSH;
    pop_ok = write_ok && addr == ADDR_REPORT_POP;
    abort_request = write_ok && addr == ADDR_CTRL && pwdata[0];
    next = aborting ? -1 : next_start();
    start_fire = next >= 0 && start_ready;
    report_job = report.job;
    report_take   = report_valid && !aborting && slot[report_job].allocated
        && slot[report_job].started && !slot[report_job].reported;
    abort_start = !aborting && (abort_request || read_error || write_error);
    abort_end = aborting && abort_age >= 1 && unit_idle == '1;

    if (complete) transfers++;
    if (psel && penable && pready && !setup_seen) stray_transfers++;
    if (psel && !penable) setup_seen = 1;
    else if (psel && penable && pready) setup_seen = 0;
    if (psel && penable && !pready) access_cycles++;
    else access_cycles = 0;

    // sticky bits
    error_set    = 0;
    error_set[0] = push_try && (job_invalid() || aborting);
    error_set[1] = push_try && count == SLOTS;
    error_set[2] = read_error;
    error_set[3] = write_error;
    error_set[4] = pop_try && !head_valid();
    error_clear  = (write_ok && addr == ADDR_ERROR) ? pwdata[4:0] : 0;
    irq_clear    = (write_ok && addr == ADDR_IRQ_STATUS) ? pwdata[2:0] : 0;
    filled       = 0;
    foreach (slot[index]) begin
      if (abort_end && slot[index].allocated && !slot[index].reported) filled = 1;
    end
    irq_set = {abort_end, error_set != 0, report_take || filled};
    if ((irq_set & irq_clear) != 0 || (error_set & error_clear) != 0) w1c_races++;
    irq_out      = (irq_status & rw[ADDR_IRQ_ENABLE][2:0]) != 0;
    irq_status   = (irq_status & ~irq_clear) | irq_set;
    error_bits   = (error_bits & ~error_clear) | error_set;

    // register writes
    rdptr_before = rw[ADDR_RING_RDPTR];
    restart      = write_ok && (addr == ADDR_RING_BASE || addr == ADDR_RING_SIZE);
    if (write_ok && rw_mask.exists(addr)) begin
      rw[addr] = pwdata & rw_mask[addr];
    end
    if (restart) begin
      rw[ADDR_RING_RDPTR] = 0;
    end
    rdptr_moved = rw[ADDR_RING_RDPTR] != rdptr_before;

    // queue
    if (push_try && !push_ok) refused_pushes++;
    if (push_ok) begin
      slot[push_ptr].allocated = 1;
      slot[push_ptr].started   = 0;
      slot[push_ptr].reported  = 0;
      slot[push_ptr].job       = expected_job();
      push_ptr                 = (push_ptr + 1) % SLOTS;
      count++;
      idr = !idr;
      pushes++;
    end

    if (start_fire) begin
      slot[next].started = 1;
      frame_seq++;
    end

    if (report_take) begin
      slot[report_job].reported = 1;
      slot[report_job].offset   = report.start_offset;
      slot[report_job].bytes    = report.bytes;
      slot[report_job].status   = report.status;
      idr_reported              = slot[report_job].job.idr_pic_id;
      reports++;
    end

    if (abort_end) begin
      foreach (slot[index]) begin
        if (slot[index].allocated && !slot[index].reported) begin
          slot[index].reported = 1;
          slot[index].offset   = ring_wrptr;
          slot[index].bytes    = 0;
          slot[index].status   = slot[index].started ? abort_status : 3'd5;
          abort_reports++;
        end
      end
    end

    if (pop_ok) begin
      slot[pop_ptr].allocated = 0;
      slot[pop_ptr].started   = 0;
      slot[pop_ptr].reported  = 0;
      pop_ptr                 = (pop_ptr + 1) % SLOTS;
      count--;
      pops++;
    end

    // abort
    if (aborting) frame_seq = 0;
    if (aborting) abort_age++;
    if (abort_start) begin
      aborting     = 1;
      abort_age    = 0;
      abort_status = read_error ? 3'd3 : write_error ? 3'd4 : 3'd2;
      aborts++;
    end else if (abort_end) begin
      aborting = 0;
      idr      = !idr_reported;
    end
  endfunction

  function automatic void summary();
    $display("model: %0d transfers, %0d pushes (%0d refused), %0d reports, %0d pops", transfers,
             pushes, refused_pushes, reports, pops);
    $display("model: %0d access phases refused because their setup phase was not seen",
             stray_transfers);
    $display("model: %0d aborts with %0d abort reports, %0d clears against a set, %0d resets",
             aborts, abort_reports, w1c_races, resets);
  endfunction

endmodule
