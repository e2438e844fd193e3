rtl/pkg/alr_pkg.sv
rtl/common/alr_ram_sp.sv
rtl/common/alr_clk_gate.sv
rtl/nbr/alr_nbr_side.sv
rtl/nbr/alr_nbr.sv
dv/unit/nbr/tb_nbr.sv
