[tasks]
order
progress

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_cabac_merge.sv fv_cabac_merge.sv --top fv_cabac_merge
progress: read_slang -D FORMAL -D SYNTHESIS -D MERGE_PROGRESS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_cabac_merge.sv fv_cabac_merge.sv --top fv_cabac_merge
prep -top fv_cabac_merge

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../rtl/cabac/alr_cabac_pkg.sv
../../../rtl/cabac/alr_cabac_merge.sv
fv_cabac_merge.sv
