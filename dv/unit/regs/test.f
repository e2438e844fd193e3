rtl/pkg/alr_pkg.sv
rtl/regs/alr_regs_pkg.sv
rtl/regs/alr_regs_queue.sv
rtl/regs/alr_regs.sv
dv/tb/alr_apb_if.sv
dv/tb/alr_apb_driver.sv
dv/unit/regs/tb_regs_cap_pkg.sv
dv/unit/regs/tb_regs_model.sv
dv/unit/regs/tb_regs_units.sv
dv/unit/regs/tb_regs.sv
