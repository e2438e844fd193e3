[tasks]
induction
bmc

[options]
induction: mode prove
induction: depth 6
bmc: mode bmc
bmc: depth 40

[engines]
induction: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv fv_onebin_pkg.sv fv_onebin_lps_rom.sv fv_onebin_lps.sv fv_onebin_arith.sv fv_onebin_arith_proof.sv --top fv_onebin_arith_proof
prep -top fv_onebin_arith_proof
# the case tables become read-only memories, which induction would leave free
memory_map
opt -fast

[files]
../../../rtl/pkg/alr_pkg.sv
ref/fv_onebin_pkg.sv
ref/fv_onebin_lps_rom.sv
ref/fv_onebin_lps.sv
ref/fv_onebin_arith.sv
ref/fv_onebin_arith_proof.sv
