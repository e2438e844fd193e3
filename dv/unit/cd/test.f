-f rtl/cd/files.f
rtl/common/alr_clk_gate.sv
dv/unit/cd/tb_cd.sv
dv/unit/cd/tb_cd_cover.sv
