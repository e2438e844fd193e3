package alr_apb_driver_pkg;

  import alr_pkg::*;

  typedef struct {
    logic [APB_DATA_W-1:0] data;
    logic                  error;
    int unsigned           waits;
    bit                    dropped;
  } apb_result_t;

  class alr_apb_driver;

    virtual alr_apb_if vif;
    int unsigned       idle_min;
    int unsigned       idle_max;
    int unsigned       wait_limit;
    int unsigned       transfers;
    int unsigned       other_pct;

    function new(virtual alr_apb_if bus);
      vif        = bus;
      idle_min   = 0;
      idle_max   = 0;
      wait_limit = 64;
      transfers  = 0;
      other_pct  = 0;
    endfunction

    // callers start and end right after a rising edge
    task automatic release_bus();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    task automatic idle(int unsigned cycles);
      release_bus();
      repeat (cycles) @(posedge vif.clk);
    endtask

    task automatic gap();
      int unsigned cycles;
      cycles = idle_min;
      if (idle_max > idle_min) begin
        cycles += $urandom_range(idle_max - idle_min);
      end
      if (cycles != 0 && other_pct != 0) begin
        other_transfers(cycles);
      end else if (cycles != 0) begin
        idle(cycles);
      end
    endtask

    // transfers to other completers, seen here with PSEL low and PENABLE high in their access
    // phases, which follow a setup phase and can have wait states
    task automatic other_transfers(int unsigned cycles);
      logic enable;
      enable = 1'b0;
      for (int unsigned c = 0; c < cycles; c++) begin
        if (enable) begin
          enable = $urandom_range(2) == 0;
        end else begin
          enable = c != 0 && $urandom_range(99) < other_pct;
        end
        vif.psel    <= 1'b0;
        vif.penable <= enable;
        vif.pwrite  <= 1'($urandom);
        vif.paddr   <= APB_ADDR_W'($urandom);
        vif.pwdata  <= APB_DATA_W'($urandom);
        vif.pstrb   <= 4'($urandom);
        vif.pprot   <= 3'($urandom);
        @(posedge vif.clk);
      end
    endtask

    // a reset drops the transfer
    task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                            output apb_result_t result);
      result = '{data: '0, error: 1'b0, waits: 0, dropped: 1'b0};
      gap();

      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : APB_DATA_W'($urandom);
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'($urandom);
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        result.dropped = 1'b1;
        release_bus();
        return;
      end

      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          result.dropped = 1'b1;
          break;
        end
        if (vif.pready) begin
          result.data  = vif.prdata;
          result.error = vif.pslverr;
          break;
        end
        result.waits++;
        if (result.waits > wait_limit) begin
          $error("apb transfer at 0x%03h waited more than %0d cycles", addr, wait_limit);
          result.dropped = 1'b1;
          break;
        end
      end

      transfers++;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                         output apb_result_t result, input logic [3:0] strb = 4'hf);
      transfer(1'b1, addr, data, strb, result);
    endtask

    task automatic read(input logic [APB_ADDR_W-1:0] addr, output apb_result_t result);
      transfer(1'b0, addr, '0, 4'h0, result);
    endtask

  endclass

endpackage
