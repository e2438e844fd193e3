[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv alr_cabac_init_rom.sv fv_cabac_ctx_free.sv alr_cabac_hpc_window.sv alr_cabac_hpc_range.sv alr_cabac_hpc.sv alr_cabac_front.sv alr_cabac_merge.sv alr_cabac_low.sv alr_cabac_emit.sv alr_cabac_pack.sv alr_cabac_hold.sv alr_cabac.sv fv_onebin_pkg.sv fv_onebin_lps_rom.sv fv_onebin_lps.sv fv_onebin_ctx.sv fv_onebin_seq.sv fv_onebin_arith.sv fv_onebin_pack.sv fv_onebin.sv fv_cabac_feed.sv fv_cabac_watch.sv fv_cabac_slice_core.sv fv_cabac_miter.sv --top fv_cabac_miter
prep -top fv_cabac_miter
memory_map
opt -fast

[files]
../../../../rtl/pkg/alr_pkg.sv
../../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../../rtl/cabac/alr_cabac_pkg.sv
../../../../rtl/common/alr_fifo.sv
../../../../rtl/common/alr_ram_sp.sv
../../../../rtl/cabac/alr_cabac_init_rom.sv
../fv_cabac_ctx_free.sv
../../../../rtl/cabac/alr_cabac_hpc_window.sv
../../../../rtl/cabac/alr_cabac_hpc_range.sv
../../../../rtl/cabac/alr_cabac_hpc.sv
../../../../rtl/cabac/alr_cabac_front.sv
../../../../rtl/cabac/alr_cabac_merge.sv
../../../../rtl/cabac/alr_cabac_low.sv
../../../../rtl/cabac/alr_cabac_emit.sv
../../../../rtl/cabac/alr_cabac_pack.sv
../../../../rtl/cabac/alr_cabac_hold.sv
../../../../rtl/cabac/alr_cabac.sv
../ref/fv_onebin_pkg.sv
../ref/fv_onebin_lps_rom.sv
../ref/fv_onebin_lps.sv
../ref/fv_onebin_ctx.sv
../ref/fv_onebin_seq.sv
../ref/fv_onebin_arith.sv
../ref/fv_onebin_pack.sv
../ref/fv_onebin.sv
../fv_cabac_feed.sv
../fv_cabac_watch.sv
../fv_cabac_slice_core.sv
../fv_cabac_miter.sv
