[tasks]
induction
bmc

[options]
induction: mode prove
induction: depth 2
bmc: mode bmc
bmc: depth 20

[engines]
induction: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_cabac_emit.sv --top alr_cabac_emit
prep -top alr_cabac_emit

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../rtl/cabac/alr_cabac_pkg.sv
../../../rtl/cabac/alr_cabac_emit.sv
