module alr_axi_rd_mem
  import alr_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 32
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_arvalid,
    output logic                 o_arready,
    input  logic [ AXI_ID_W-1:0] i_arid,
    input  logic [   ADDR_W-1:0] i_araddr,
    input  logic [AXI_LEN_W-1:0] i_arlen,
    input  logic [          2:0] i_arsize,
    input  logic [          1:0] i_arburst,
    input  logic [          3:0] i_arcache,
    input  logic [          2:0] i_arprot,
    output logic                 o_rvalid,
    input  logic                 i_rready,
    output logic [ AXI_ID_W-1:0] o_rid,
    output logic [RD_DATA_W-1:0] o_rdata,
    output logic [          1:0] o_rresp,
    output logic                 o_rlast
);

  localparam int unsigned WORD_BYTES = RD_DATA_W / 8;
  localparam int unsigned PLANE_LUMA = 0;
  localparam int unsigned PLANE_CHROMA = 1;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct {
    addr_t               addr;
    int unsigned         len;
    logic [AXI_ID_W-1:0] id;
    longint unsigned     due;
  } burst_t;

  // knobs
  int unsigned                     latency_min = 1;
  int unsigned                     latency_max = 1;
  int unsigned                     ar_stall_pct = 0;
  int unsigned                     r_stall_pct = 0;
  int unsigned                     stall_run = 1;
  bit                              error_enable = 1'b0;
  addr_t                           error_lo = '0;
  addr_t                           error_hi = '0;
  logic            [          1:0] error_resp = AXI_RESP_SLVERR;
  bit                              strict = 1'b1;
  bit                              rready_low_in_reset = 1'b1;

  // counters since the last reset of the model
  longint unsigned                 bursts_issued;
  longint unsigned                 bursts_completed;
  longint unsigned                 beats_returned;
  longint unsigned                 error_beats;
  longint unsigned                 stray_beats;
  longint unsigned                 protocol_errors;
  int unsigned                     max_outstanding;
  longint unsigned                 stall_cycles;

  // sparse memory, one entry per 16-byte word that holds a written byte
  logic            [RD_DATA_W-1:0] words                        [addr_t];

  burst_t                          queue                        [     $];
  longint unsigned                 cycle;
  int unsigned                     beat;
  logic                            ar_wait;
  addr_t                           ar_wait_addr;
  logic            [AXI_LEN_W-1:0] ar_wait_len;
  int unsigned                     ar_stall_left;
  int unsigned                     r_stall_left;

  function automatic logic [7:0] poison(addr_t addr);
    return 8'hc3 ^ addr[7:0] ^ {addr[11:8], addr[15:12]};
  endfunction

  function automatic logic [RD_DATA_W-1:0] poison_word(addr_t word_addr);
    logic [RD_DATA_W-1:0] word;
    for (int i = 0; i < WORD_BYTES; i++) begin
      word[i*8+:8] = poison(word_addr + addr_t'(i));
    end
    return word;
  endfunction

  // byte access
  function automatic void write_byte(addr_t addr, logic [7:0] value);
    addr_t word_addr;
    word_addr = {addr[ADDR_W-1:4], 4'b0000};
    if (!words.exists(word_addr)) begin
      words[word_addr] = poison_word(word_addr);
    end
    words[word_addr][addr[3:0]*8+:8] = value;
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    addr_t word_addr;
    word_addr = {addr[ADDR_W-1:4], 4'b0000};
    if (words.exists(word_addr)) begin
      return words[word_addr][addr[3:0]*8+:8];
    end
    return poison(addr);
  endfunction

  function automatic void clear_memory();
    words.delete();
  endfunction

  // reproducible pixel of a generated frame, byte x of line y of a plane
  function automatic logic [7:0] pattern_byte(int unsigned seed, int unsigned plane, int unsigned x,
                                              int unsigned y);
    int unsigned h;
    h = seed * 32'h9e3779b1 ^ (plane * 32'h85ebca6b) ^ (x * 32'h27d4eb2f) ^ (y * 32'h165667b1);
    h = h ^ (h >> 15);
    h = h * 32'h2c1b3c6d;
    h = h ^ (h >> 12);
    return h[7:0];
  endfunction

  function automatic void load_nv12_pattern(
      int unsigned seed, int unsigned width, int unsigned height, addr_t luma_addr,
      int unsigned luma_stride, addr_t chroma_addr, int unsigned chroma_stride);
    for (int unsigned y = 0; y < height; y++) begin
      for (int unsigned x = 0; x < width; x++) begin
        write_byte(luma_addr + addr_t'(y * luma_stride + x), pattern_byte(seed, PLANE_LUMA, x, y));
      end
    end
    for (int unsigned y = 0; y < height / 2; y++) begin
      for (int unsigned x = 0; x < width; x++) begin
        write_byte(chroma_addr + addr_t'(y * chroma_stride + x), pattern_byte(
                   seed, PLANE_CHROMA, x, y));
      end
    end
  endfunction

  // one frame of a raw NV12 file
  task automatic load_nv12_file(string path, int unsigned frame, int unsigned width,
                                int unsigned height, addr_t luma_addr, int unsigned luma_stride,
                                addr_t chroma_addr, int unsigned chroma_stride);
    int fd;
    int value;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    void'($fseek(fd, frame * width * height * 3 / 2, 0));
    for (int unsigned y = 0; y < height + height / 2; y++) begin
      for (int unsigned x = 0; x < width; x++) begin
        value = $fgetc(fd);
        if (value < 0) begin
          $fatal(1, "%s ends inside frame %0d", path, frame);
        end
        if (y < height) begin
          write_byte(luma_addr + addr_t'(y * luma_stride + x), value[7:0]);
        end else begin
          write_byte(chroma_addr + addr_t'((y - height) * chroma_stride + x), value[7:0]);
        end
      end
    end
    $fclose(fd);
  endtask

  function automatic void set_error_range(addr_t lo, addr_t hi, logic [1:0] resp);
    error_lo     = lo;
    error_hi     = hi;
    error_resp   = resp;
    error_enable = 1'b1;
  endfunction

  function automatic void clear_error_range();
    error_enable = 1'b0;
  endfunction

  function automatic int unsigned outstanding();
    return int'(bursts_issued - bursts_completed);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // a stall that starts lasts 1 to stall_run cycles
  function automatic bit stall(int unsigned pct, ref int unsigned left);
    if (left != 0) begin
      left--;
      return 1'b1;
    end
    if (!chance(pct)) begin
      return 1'b0;
    end
    if (stall_run > 1) begin
      left = $urandom_range(stall_run - 1);
    end
    return 1'b1;
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    $error("axi read: %s", text);
  endfunction

  // address channel checks
  function automatic void check_request();
    int unsigned offset;
    offset = int'(i_araddr[11:0]) + (int'(i_arlen) + 1) * WORD_BYTES;
    if (i_arlen > AXI_LEN_W'(BURST_BEATS_MAX - 1)) begin
      protocol_error($sformatf("ARLEN %0d above 15", i_arlen));
    end
    if (i_arsize != 3'd4) begin
      protocol_error($sformatf("ARSIZE %0d", i_arsize));
    end
    if (i_arburst != AXI_BURST_INCR) begin
      protocol_error($sformatf("ARBURST %0d", i_arburst));
    end
    if (i_araddr[3:0] != 4'd0) begin
      protocol_error($sformatf("ARADDR %h not word aligned", i_araddr));
    end
    if (offset > 4096) begin
      protocol_error($sformatf("burst at %h of %0d beats crosses 4 KB", i_araddr, i_arlen + 1));
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (i_arvalid) begin
        protocol_error("ARVALID in reset");
      end
      if (i_rready && rready_low_in_reset) begin
        protocol_error("RREADY in reset");
      end
      queue.delete();
      beat             = 0;
      ar_wait          = 1'b0;
      cycle            = 0;
      bursts_issued    = 0;
      bursts_completed = 0;
      beats_returned   = 0;
      error_beats      = 0;
      stray_beats      = 0;
      max_outstanding  = 0;
      stall_cycles     = 0;
      ar_stall_left    = 0;
      r_stall_left     = 0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
    end else begin
      logic   take;
      burst_t head;
      addr_t  beat_addr;

      cycle++;

      // valid held until ready with a stable payload
      if (ar_wait && (!i_arvalid || (i_araddr != ar_wait_addr) || (i_arlen != ar_wait_len))) begin
        protocol_error("ARVALID or its payload changed before ARREADY");
      end
      ar_wait      = i_arvalid && !o_arready;
      ar_wait_addr = i_araddr;
      ar_wait_len  = i_arlen;

      // accept a request
      if (i_arvalid && o_arready) begin
        burst_t burst;
        check_request();
        burst.addr = i_araddr;
        burst.len  = int'(i_arlen) + 1;
        burst.id   = i_arid;
        burst.due  = cycle + longint'($urandom_range(latency_max, latency_min));
        queue.push_back(burst);
        bursts_issued++;
        if (outstanding() > max_outstanding) begin
          max_outstanding = outstanding();
        end
      end
      o_arready <= (queue.size() < QUEUE_DEPTH) && !stall(ar_stall_pct, ar_stall_left);

      // data beat taken
      take = o_rvalid && i_rready;
      if (o_rvalid && !i_rready) begin
        stall_cycles++;
      end
      if (take) begin
        beats_returned++;
        if (o_rlast) begin
          void'(queue.pop_front());
          bursts_completed++;
          beat = 0;
        end else begin
          beat++;
        end
      end

      // next beat, held until taken
      if (o_rvalid && !take) begin
        o_rvalid <= 1'b1;
      end else if ((queue.size() != 0) && (queue[0].due <= cycle) && !stall(
              r_stall_pct, r_stall_left
          )) begin
        head      = queue[0];
        beat_addr = head.addr + addr_t'(beat * WORD_BYTES);
        o_rvalid <= 1'b1;
        o_rid    <= head.id;
        o_rlast  <= (beat == head.len - 1);
        if (words.exists(beat_addr)) begin
          o_rdata <= words[beat_addr];
        end else begin
          o_rdata <= poison_word(beat_addr);
          stray_beats++;
          if (strict) begin
            $error("axi read: beat at %h reads memory that holds no frame data", beat_addr);
          end
        end
        if (error_enable && (beat_addr >= error_lo) && (beat_addr < error_hi)) begin
          o_rresp <= error_resp;
          error_beats++;
        end else begin
          o_rresp <= AXI_RESP_OKAY;
        end
      end else begin
        o_rvalid <= 1'b0;
      end
    end
  end

  // cache and protection attributes are not modelled
  logic unused_attributes;
  assign unused_attributes = ^{i_arcache, i_arprot};

endmodule
