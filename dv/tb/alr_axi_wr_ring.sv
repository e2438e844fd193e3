module alr_axi_wr_ring
  import alr_pkg::*;
#(
    parameter int unsigned MAX_PENDING = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [ADDR_W-1:0] i_ring_base,
    input  logic [      31:0] i_ring_size,
    input  logic [      31:0] i_wrptr,
    output logic [      31:0] o_rdptr,
    output logic              o_rdptr_write,

    input  logic                   i_awvalid,
    output logic                   o_awready,
    input  logic [   AXI_ID_W-1:0] i_awid,
    input  logic [     ADDR_W-1:0] i_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_awlen,
    input  logic [            2:0] i_awsize,
    input  logic [            1:0] i_awburst,
    input  logic [            3:0] i_awcache,
    input  logic [            2:0] i_awprot,
    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  logic [  WR_DATA_W-1:0] i_wdata,
    input  logic [WR_DATA_W/8-1:0] i_wstrb,
    input  logic                   i_wlast,
    output logic                   o_bvalid,
    input  logic                   i_bready,
    output logic [   AXI_ID_W-1:0] o_bid,
    output logic [            1:0] o_bresp
);

  localparam int unsigned BEAT_BYTES = WR_DATA_W / 8;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    int unsigned       sent;
    longint            ready_at;
    logic [1:0]        resp;
  } burst_t;

  // knobs, set by the testbench
  int unsigned                  aw_stall = 20;
  int unsigned                  w_stall = 20;
  int unsigned                  b_stall = 20;
  int unsigned                  b_latency = 8;
  int unsigned                  b_latency_min = 0;
  int unsigned                  stall_run = 1;
  int unsigned                  host_pause = 30;
  int unsigned                  host_rate = 16;
  int unsigned                  error_after = 0;
  int unsigned                  error_count = 1;
  logic        [           1:0] error_resp = AXI_RESP_SLVERR;

  // results
  byte                          host_bytes                   [$];
  longint                       cycle = 0;
  longint                       bursts = 0;
  longint                       beats = 0;
  longint                       errors = 0;
  longint                       partial_beats = 0;
  longint                       continued_beats = 0;
  longint                       bursts_to_4k = 0;
  longint                       bursts_to_ring_end = 0;
  longint                       ring_wraps = 0;
  longint                       full_cycles = 0;
  int unsigned                  most_pending = 0;
  logic        [          31:0] written_end = '0;

  byte                          memory                       [logic [ADDR_W-1:0]];
  bit                           fresh                        [logic [ADDR_W-1:0]];
  burst_t                       address_queue                [$];
  burst_t                       data_queue                   [$];
  burst_t                       response_queue               [$];
  longint                       burst_count = 0;
  int unsigned                  hold_cycles = 0;
  int unsigned                  write_stall_cycles = 0;
  bit                           discard_request = 1'b0;
  bit                           restart_request = 1'b0;

  logic                         awready_r;
  logic                         wready_r;
  logic                         bvalid_r;
  logic        [           1:0] bresp_r;
  logic        [          31:0] rdptr_r;
  logic                         rdptr_write_r;
  logic                         aw_wait_r;
  logic        [    ADDR_W-1:0] aw_addr_r;
  logic        [ AXI_LEN_W-1:0] aw_len_r;
  logic                         w_wait_r;
  logic        [ WR_DATA_W-1:0] w_data_r;
  logic        [BEAT_BYTES-1:0] w_strb_r;
  logic                         w_last_r;
  int unsigned                  aw_stall_left = 0;
  int unsigned                  w_stall_left = 0;
  int unsigned                  b_stall_left = 0;

  function automatic void fail(string message);
    errors++;
    $error("axi ring: %s", message);
  endfunction

  function automatic int unsigned ring_distance(longint from, longint to);
    longint size = longint'(i_ring_size);
    return 32'(((to - from) % size + size) % size);
  endfunction

  // a stall that starts lasts 1 to stall_run cycles
  function automatic bit stall(int unsigned pct, ref int unsigned left);
    if (left != 0) begin
      left--;
      return 1'b1;
    end
    if ($urandom_range(99) >= pct) begin
      return 1'b0;
    end
    if (stall_run > 1) begin
      left = $urandom_range(stall_run - 1);
    end
    return 1'b1;
  endfunction

  // hold the host reader for a number of cycles, so the ring fills
  task automatic hold(int unsigned cycles);
    hold_cycles = cycles;
  endtask

  // AWREADY and WREADY low for a number of cycles
  task automatic stall_writes(int unsigned cycles);
    write_stall_cycles = cycles;
  endtask

  // the host skips whatever the writer has committed
  task automatic discard();
    discard_request = 1'b1;
    while (discard_request) @(posedge i_clk);
  endtask

  // the host pointer restarts with the ring
  task automatic restart();
    restart_request = 1'b1;
    while (restart_request) @(posedge i_clk);
    host_bytes.delete();
  endtask

  // bursts error_after to error_after + error_count - 1, counted from reset, get SLVERR
  task automatic inject_error(int unsigned after, int unsigned count);
    error_after = int'(burst_count) + after;
    error_count = count;
  endtask

  // every burst still owed a response gets error_resp, except a response already on the bus
  task automatic fail_pending();
    foreach (address_queue[index]) address_queue[index].resp = error_resp;
    foreach (response_queue[index]) begin
      if (index != 0 || !bvalid_r) response_queue[index].resp = error_resp;
    end
  endtask

  // address channel
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      aw_wait_r <= 1'b0;
      address_queue.delete();
      data_queue.delete();
      response_queue.delete();
      if (i_awvalid || i_wvalid || i_bready) fail("valid or bready during reset");
    end else begin
      if (aw_wait_r && (!i_awvalid || i_awaddr != aw_addr_r || i_awlen != aw_len_r)) begin
        fail("write address dropped or changed before awready");
      end
      aw_wait_r <= i_awvalid && !awready_r;
      aw_addr_r <= i_awaddr;
      aw_len_r  <= i_awlen;
      if (i_awvalid && awready_r) begin
        burst_t      burst;
        int unsigned bytes;
        bytes = (int'(i_awlen) + 1) * BEAT_BYTES;
        if (i_awid != '0) fail($sformatf("awid %0d", i_awid));
        if (i_awburst != AXI_BURST_INCR) fail("burst type not INCR");
        if (i_awsize != 3'($clog2(BEAT_BYTES))) fail($sformatf("awsize %0d", i_awsize));
        if (i_awcache != 4'b0011 || i_awprot != 3'b000) fail("awcache or awprot");
        if (int'(i_awlen) >= BURST_BEATS_MAX) fail($sformatf("awlen %0d", i_awlen));
        if (i_awaddr[2:0] != '0) fail($sformatf("unaligned address %h", i_awaddr));
        if ((i_awaddr & 32'hfff) + bytes > 4096)
          fail($sformatf("burst at %h crosses 4 KB", i_awaddr));
        if (i_awaddr < i_ring_base || longint'(i_awaddr) + bytes > longint'(i_ring_base) + i_ring_size) begin
          fail($sformatf("burst at %h of %0d bytes leaves the ring", i_awaddr, bytes));
        end
        if (((i_awaddr + bytes) & 32'hfff) == 0) bursts_to_4k++;
        if (longint'(i_awaddr) + bytes == longint'(i_ring_base) + i_ring_size) bursts_to_ring_end++;
        burst.addr     = i_awaddr;
        burst.beats    = int'(i_awlen) + 1;
        burst.sent     = 0;
        burst.ready_at = 0;
        burst_count++;
        burst.resp = (error_after != 0 && burst_count >= longint'(error_after)
                      && burst_count < longint'(error_after + error_count)) ? error_resp : AXI_RESP_OKAY;
        address_queue.push_back(burst);
        bursts++;
      end
      awready_r <= (address_queue.size() + data_queue.size() + response_queue.size() < MAX_PENDING)
          && !stall(
          aw_stall, aw_stall_left
      ) && (write_stall_cycles == 0);
      if (address_queue.size() + response_queue.size() > most_pending) begin
        most_pending = address_queue.size() + response_queue.size();
      end
    end
  end

  // data channel, beats follow the addresses in order
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      wready_r <= 1'b0;
      w_wait_r <= 1'b0;
    end else begin
      if (w_wait_r && (!i_wvalid || i_wdata != w_data_r || i_wstrb != w_strb_r || i_wlast != w_last_r)) begin
        fail("write data dropped or changed before wready");
      end
      w_wait_r <= i_wvalid && !wready_r;
      w_data_r <= i_wdata;
      w_strb_r <= i_wstrb;
      w_last_r <= i_wlast;
      if (i_wvalid && wready_r) begin
        if (address_queue.size() == 0) begin
          fail("write data without an address");
        end else begin
          burst_t                   burst;
          logic        [ADDR_W-1:0] addr;
          int unsigned              first;
          int unsigned              last;
          bit                       ones;
          burst = address_queue[0];
          addr  = burst.addr + ADDR_W'(burst.sent * BEAT_BYTES);
          beats++;

          // strobes: one run of ones, full except at the ends of the burst
          first = BEAT_BYTES;
          last  = 0;
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            if (i_wstrb[lane]) begin
              if (first == BEAT_BYTES) first = lane;
              last = lane;
            end
          end
          if (first == BEAT_BYTES) fail("beat without strobes");
          ones = 1'b1;
          for (int lane = int'(first); lane <= int'(last); lane++) ones &= i_wstrb[lane];
          if (!ones) fail($sformatf("strobes %b not contiguous", i_wstrb));
          if (burst.sent != 0 && first != 0)
            fail($sformatf("strobes %b start late inside a burst", i_wstrb));
          if (burst.sent + 1 != burst.beats && last != BEAT_BYTES - 1) begin
            fail($sformatf("strobes %b end early inside a burst", i_wstrb));
          end
          if (i_wstrb != '1) partial_beats++;
          if (burst.sent == 0 && first != 0) continued_beats++;

          // only free bytes are written, and the byte before the read pointer stays free
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            if (i_wstrb[lane]) begin
              longint offset;
              offset = longint'(addr) + lane - longint'(i_ring_base);
              if (ring_distance(
                      i_wrptr, offset
                  ) >= ring_distance(
                      i_wrptr, longint'(rdptr_r) - 1
                  )) begin
                fail($sformatf(
                     "write of ring offset %0d with pointers %0d and %0d", offset, i_wrptr, rdptr_r
                     ));
              end
              memory[addr+ADDR_W'(lane)] = i_wdata[8*lane+:8];
              fresh[addr+ADDR_W'(lane)]  = 1'b1;
              if (burst.sent + 1 == burst.beats) begin
                written_end = 32'((offset + 1) % longint'(i_ring_size));
              end
            end
          end

          burst.sent++;
          if (i_wlast != (burst.sent == burst.beats)) fail("wlast misplaced");
          if (burst.sent == burst.beats) begin
            burst.ready_at = cycle + longint'($urandom_range(b_latency, b_latency_min));
            void'(address_queue.pop_front());
            response_queue.push_back(burst);
          end else begin
            address_queue[0] = burst;
          end
        end
      end
      wready_r <= (address_queue.size() != 0) && !stall(
          w_stall, w_stall_left
      ) && (write_stall_cycles == 0);
    end
  end

  // responses in order
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= AXI_RESP_OKAY;
    end else begin
      if (bvalid_r && i_bready) begin
        void'(response_queue.pop_front());
      end
      if (bvalid_r && !i_bready) begin
        bvalid_r <= 1'b1;
      end else if (response_queue.size() != 0 && response_queue[0].ready_at <= cycle && !stall(
              b_stall, b_stall_left
          )) begin
        bvalid_r <= 1'b1;
        bresp_r  <= response_queue[0].resp;
      end else begin
        bvalid_r <= 1'b0;
      end
    end
  end

  // host reader, bytes between its pointer and the writer's
  always @(posedge i_clk) begin
    cycle         <= cycle + 1;
    rdptr_write_r <= 1'b0;
    if (write_stall_cycles != 0) write_stall_cycles--;
    if (!i_rst_n || restart_request) begin
      rdptr_r <= '0;
      written_end     = '0;
      hold_cycles     = 0;
      restart_request = 1'b0;
      fresh.delete();
    end else if (discard_request) begin
      int unsigned skip;
      skip = ring_distance(longint'(rdptr_r), longint'(i_wrptr));
      for (int unsigned index = 0; index < skip; index++) begin
        fresh[i_ring_base+ADDR_W'((longint'(rdptr_r)+index)%i_ring_size)] = 1'b0;
      end
      rdptr_r       <= i_wrptr;
      rdptr_write_r <= 1'b1;
      discard_request = 1'b0;
    end else begin
      int unsigned ready;
      ready = ring_distance(longint'(rdptr_r), longint'(i_wrptr));
      // full: no room left for a whole burst
      if (ready + BURST_BEATS_MAX * BEAT_BYTES >= i_ring_size) full_cycles++;
      if (hold_cycles != 0) begin
        hold_cycles--;
      end else if (ready != 0 && $urandom_range(99) >= host_pause) begin
        int unsigned        take;
        logic        [31:0] pointer;
        take    = 1 + $urandom_range(host_rate - 1);
        pointer = rdptr_r;
        if (take > ready) take = ready;
        for (int unsigned index = 0; index < take; index++) begin
          logic [ADDR_W-1:0] addr;
          addr = i_ring_base + pointer;
          if (!fresh.exists(addr) || !fresh[addr]) begin
            fail($sformatf(
                 "host read ring offset %0d, which was not written (read pointer %0d, write pointer %0d)",
                 pointer,
                 rdptr_r,
                 i_wrptr
                 ));
          end
          host_bytes.push_back(memory.exists(addr) ? memory[addr] : 8'h00);
          fresh[addr] = 1'b0;
          pointer     = (pointer + 1 == i_ring_size) ? '0 : pointer + 1;
          if (pointer == 0) ring_wraps++;
        end
        rdptr_r       <= pointer;
        rdptr_write_r <= 1'b1;
      end
    end
  end

  assign o_awready     = awready_r;
  assign o_wready      = wready_r;
  assign o_bvalid      = bvalid_r;
  assign o_bresp       = bresp_r;
  assign o_bid         = '0;
  assign o_rdptr       = rdptr_r;
  assign o_rdptr_write = rdptr_write_r;

endmodule
