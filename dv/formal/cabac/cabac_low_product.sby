[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv fv_cabac_low_pkg.sv fv_cabac_low_product.sv --top fv_cabac_low_product
prep -top fv_cabac_low_product

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../rtl/cabac/alr_cabac_pkg.sv
fv_cabac_low_pkg.sv
fv_cabac_low_product.sv
