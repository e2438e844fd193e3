module gls_probe #(
    parameter int unsigned IN_W  = 1,
    parameter int unsigned OUT_W = 1
) (
    input logic             i_clk,
    input logic [ IN_W-1:0] i_inputs,
    input logic [OUT_W-1:0] i_outputs
);

  // values just before each rising edge, as the netlist will see them
  clocking sample @(posedge i_clk);
    input i_inputs;
    input i_outputs;
  endclocking

  int          file;
  int unsigned cycles;
  int unsigned limit;
  bit          active;

  // a testbench with a second copy of the unit records only the one named by +gls_scope
  initial begin
    string path;
    string scope;
    string name;
    name   = $sformatf("%m.");
    active = 1'b0;
    file   = 0;
    cycles = 0;
    if (!$value$plusargs("gls_scope=%s", scope)) begin
      $fatal(1, "gls_probe: +gls_scope not given");
    end
    scope = $sformatf("%s.u_gls_probe.", scope);
    if (name.len() >= scope.len() && name.substr(0, scope.len() - 1) == scope) begin
      active = 1'b1;
      if (!$value$plusargs("gls_vectors=%s", path)) begin
        $fatal(1, "gls_probe: +gls_vectors not given");
      end
      if (!$value$plusargs("gls_cycles=%d", limit)) begin
        limit = 0;
      end
      file = $fopen(path, "w");
      if (file == 0) begin
        $fatal(1, "gls_probe: cannot write %s", path);
      end
    end
  end

  always @(sample) begin
    if (active && (limit == 0 || cycles < limit)) begin
      $fwrite(file, "%h %h\n", sample.i_inputs, sample.i_outputs);
      cycles <= cycles + 1;
    end
  end

  final if (active) $fclose(file);

endmodule
