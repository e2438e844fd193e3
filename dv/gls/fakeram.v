module gls_fakeram #(
    parameter BITS = 32
) (
    output reg [BITS-1:0] rd_out,
    input      [     7:0] addr_in,
    input                 we_in,
    input      [BITS-1:0] wd_in,
    input                 clk,
    input                 ce_in
);

  reg     [BITS-1:0] mem[0:255];
  integer            word;

  // the output is defined only after a read and holds while the macro is idle
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (^addr_in === 1'bx || we_in === 1'bx))) begin
      for (word = 0; word < 256; word = word + 1) mem[word] <= {BITS{1'bx}};
      rd_out <= {BITS{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {BITS{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram_256x128 (
    output [127:0] rd_out,
    input  [  7:0] addr_in,
    input          we_in,
    input  [127:0] wd_in,
    input          clk,
    input          ce_in
);
  gls_fakeram #(128) u_model (.*);
endmodule

module fakeram_256x64 (
    output [63:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [63:0] wd_in,
    input         clk,
    input         ce_in
);
  gls_fakeram #(64) u_model (.*);
endmodule

module fakeram7_256x32 (
    output [31:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [31:0] wd_in,
    input         clk,
    input         ce_in
);
  gls_fakeram #(32) u_model (.*);
endmodule
