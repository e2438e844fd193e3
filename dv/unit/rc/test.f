-f rtl/rc/files.f
rtl/common/alr_clk_gate.sv
dv/model/rc.c
dv/unit/rc/rc_dpi.c
dv/unit/rc/cap_dpi.c
dv/unit/rc/tb_rc.sv
dv/unit/rc/tb_rc_cover.sv
