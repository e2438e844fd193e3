-f rtl/fd/files.f
rtl/rec/alr_rec_pkg.sv
rtl/rec/alr_rec_fwd.sv
rtl/rec/alr_rec_quant.sv
rtl/rec/alr_rec_dequant.sv
rtl/rec/alr_rec_inv.sv
rtl/rec/alr_rec_dc.sv
rtl/rec/alr_rec.sv
rtl/common/alr_clk_gate.sv
dv/unit/loop/tb_loop.sv
dv/unit/loop/tb_fd_cover.sv
