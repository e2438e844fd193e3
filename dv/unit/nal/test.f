-f rtl/nal/files.f
rtl/common/alr_clk_gate.sv
dv/tb/alr_axi_wr_ring.sv
dv/unit/nal/tb_nal.sv
dv/unit/nal/tb_nal_cover.sv
