[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_cabac_pack.sv fv_cabac_pack_bit.sv --top fv_cabac_pack_bit
prep -top fv_cabac_pack_bit

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../rtl/cabac/alr_cabac_pkg.sv
../../../rtl/cabac/alr_cabac_pack.sv
fv_cabac_pack_bit.sv
