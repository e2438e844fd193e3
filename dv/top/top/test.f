-f rtl/top/files.f
dv/tb/alr_apb_if.sv
dv/tb/alr_apb_driver.sv
dv/tb/alr_idr_rule.sv
dv/tb/alr_axi_rd_mem.sv
dv/tb/alr_axi_wr_ring.sv
dv/top/top/tb_top_pkg.sv
dv/top/top/tb_top_meter.sv
dv/top/top/tb_top_write_watch.sv
dv/top/top/tb_top.sv
dv/unit/cd/tb_cd_cover.sv
dv/unit/loop/tb_fd_cover.sv
dv/unit/rc/tb_rc_cover.sv
dv/unit/se/tb_se_cover.sv
dv/unit/cabac/tb_cabac_cover.sv
dv/unit/nal/tb_nal_cover.sv
dv/top/top/tb_top_cover.sv
