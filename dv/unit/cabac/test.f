-f rtl/cabac/files.f
rtl/common/alr_clk_gate.sv
dv/unit/cabac/tb_cabac.sv
dv/unit/cabac/tb_cabac_cover.sv
