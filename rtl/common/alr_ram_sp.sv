module alr_ram_sp #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef ALR_ASAP7
  // tiles of 256-word fakeram macros, the narrowest that holds a slice of the word
  localparam int unsigned MACRO_WIDTH = (WIDTH <= 32) ? 32 : (WIDTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [  BANK_W-1:0] bank;
  logic [  BANK_W-1:0] read_bank_r;
  logic [         7:0] macro_addr;
  logic [PADDED_W-1:0] wdata_padded;
  logic [PADDED_W-1:0] bank_rdata   [BANKS];

  assign bank         = (BANKS > 1) ? BANK_W'(i_addr >> 8) : '0;
  assign macro_addr   = 8'(i_addr);
  assign wdata_padded = PADDED_W'(i_wdata);

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      read_bank_r <= bank;
    end
  end

  for (genvar row = 0; row < BANKS; row++) begin : g_bank
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic macro_en;

      assign macro_en = i_en && (bank == BANK_W'(row));

      if (MACRO_WIDTH == 128) begin : g_wide
        fakeram_256x128 u_macro (
            .clk    (i_clk),
            .ce_in  (macro_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_WIDTH == 64) begin : g_mid
        fakeram_256x64 u_macro (
            .clk    (i_clk),
            .ce_in  (macro_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_narrow
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (macro_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign o_rdata = WIDTH'(bank_rdata[read_bank_r]);
`else
  logic [WIDTH-1:0] mem_r   [WORDS];
  logic [WIDTH-1:0] rdata_r;

  // one access per cycle, read data one cycle later
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  // The wrapper has no reset, and at the first edge of a simulation the control flops of its
  // user still hold their power-up values, so the checks start at the second edge.
  logic checked_r = 1'b0;

  always_ff @(posedge i_clk) begin
    checked_r <= 1'b1;
  end

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!checked_r) i_en |-> (32'(i_addr) < WORDS))
  else $error("ram address %0d beyond %0d words", i_addr, WORDS);

  a_no_x_access :
  assert property (@(posedge i_clk) disable iff (!checked_r) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("ram access with unknown control");
`endif

endmodule
