-f rtl/cabac/files.f
rtl/common/alr_clk_gate.sv
dv/unit/cabac/tb_cabac.sv
dv/formal/cabac/fv_cabac_low_pkg.sv
dv/formal/cabac/fv_cabac_sva.sv
dv/unit/cabac/tb_cabac_cover.sv
