-f rtl/cabac/files.f
dv/formal/cabac/ref/fv_onebin_pkg.sv
dv/formal/cabac/ref/fv_onebin_lps_rom.sv
dv/formal/cabac/ref/fv_onebin_lps.sv
dv/formal/cabac/ref/fv_onebin_ctx.sv
dv/formal/cabac/ref/fv_onebin_seq.sv
dv/formal/cabac/ref/fv_onebin_arith.sv
dv/formal/cabac/ref/fv_onebin_pack.sv
dv/formal/cabac/ref/fv_onebin.sv
dv/formal/cabac/fv_cabac_feed.sv
dv/formal/cabac/fv_cabac_watch.sv
dv/formal/cabac/fv_cabac_slice_core.sv
dv/formal/cabac/fv_cabac_miter.sv
dv/formal/cabac_hpc/fv_cabac_hpc_ref_pkg.sv
dv/formal/cabac/fv_cabac_std_pkg.sv
dv/formal/cabac/fv_cabac_join.sv
dv/formal/cabac/fv_cabac_emit_drive.sv
dv/formal/cabac/fv_cabac_emit_std.sv
dv/formal/cabac/fv_cabac_stream.sv
dv/formal/cabac/fv_cabac_emit_stream.sv
dv/unit/cabac_miter/tb_cabac_miter.sv
