-f rtl/se/files.f
rtl/common/alr_clk_gate.sv
dv/unit/se/tb_se.sv
dv/unit/se/tb_se_cover.sv
