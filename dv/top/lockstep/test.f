-f rtl/top/files.f
dv/tb/alr_apb_if.sv
dv/tb/alr_apb_driver.sv
dv/tb/alr_idr_rule.sv
dv/tb/alr_axi_rd_mem.sv
dv/tb/alr_axi_wr_ring.sv
dv/top/lockstep/tb_lockstep.sv
