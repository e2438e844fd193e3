[tasks]
front_bound

[options]
front_bound: mode bmc
front_bound: depth 36

[engines]
front_bound: abc bmc3

[script]
front_bound: read_slang -D FORMAL -D SYNTHESIS -D JOIN_PROGRESS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_in.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_in.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_feed.sv fv_cabac_join_front.sv --top fv_cabac_join_front -G DEADLINE=34
prep
flatten
memory_map
opt -fast

[files]
../../../../rtl/pkg/alr_pkg.sv
../../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../../rtl/cabac/alr_cabac_pkg.sv
../../../../rtl/common/alr_fifo.sv
../../../../rtl/common/alr_ram_sp.sv
../../../../rtl/cabac/alr_cabac_front.sv
../../../../rtl/cabac/alr_cabac_hold.sv
../../../../rtl/cabac/alr_cabac.sv
../fv_cabac_join_hpc.sv
../fv_cabac_join_merge_in.sv
../fv_cabac_join_merge_out.sv
../fv_cabac_join_low.sv
../fv_cabac_join_emit.sv
../fv_cabac_join_pack_in.sv
../fv_cabac_join_pack_out.sv
../fv_cabac_feed.sv
../fv_cabac_join_front.sv
../fv_cabac_join_hold.sv
