[tasks]
counts
followed

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
counts: read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv fv_cabac_std_pkg.sv alr_cabac_emit.sv fv_cabac_emit_drive.sv fv_cabac_stream.sv fv_cabac_emit_stream.sv --top fv_cabac_emit_stream -G FOLLOWED=0
followed: read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv fv_cabac_std_pkg.sv alr_cabac_emit.sv fv_cabac_emit_drive.sv fv_cabac_stream.sv fv_cabac_emit_stream.sv --top fv_cabac_emit_stream -G FOLLOWED=1
prep -top fv_cabac_emit_stream
memory_map
opt -fast

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../rtl/cabac/alr_cabac_pkg.sv
fv_cabac_std_pkg.sv
../../../rtl/cabac/alr_cabac_emit.sv
fv_cabac_emit_drive.sv
fv_cabac_stream.sv
fv_cabac_emit_stream.sv
