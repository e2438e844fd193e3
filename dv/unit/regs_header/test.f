rtl/pkg/alr_pkg.sv
rtl/regs/alr_regs_pkg.sv
dv/unit/regs_header/tb_regs_header.sv
