[tasks]
fifo_2
fifo_4
fifo_8
fifo_16
front
front_count rank
front_move rank
front_rank rank
desc
desc_bound
hold
hold_full
hold_facts
hold_rank

[options]
fifo_2: mode prove
fifo_4: mode prove
fifo_8: mode prove
fifo_16: mode prove
fifo_2: depth 3
fifo_4: depth 3
fifo_8: depth 3
fifo_16: depth 3
front: mode prove
rank: mode prove
desc: mode prove
hold: mode prove
front: depth 1
rank: depth 1
desc: depth 1
hold: depth 1
hold_facts: mode prove
hold_facts: depth 1
hold_rank: mode prove
hold_rank: depth 1
desc_bound: mode bmc
desc_bound: depth 27
hold_full: mode bmc
hold_full: depth 24

[engines]
fifo_2: smtbmc yices
fifo_4: smtbmc yices
fifo_8: smtbmc yices
fifo_16: smtbmc yices
front: smtbmc bitwuzla
rank: smtbmc bitwuzla
desc: smtbmc bitwuzla
hold: smtbmc bitwuzla
hold_facts: smtbmc bitwuzla
hold_rank: smtbmc bitwuzla
desc_bound: abc bmc3
hold_full: abc bmc3

[script]
fifo_2: read_slang -D FORMAL -D SYNTHESIS alr_fifo.sv fv_cabac_join_fifo.sv --top fv_cabac_join_fifo -G DEPTH=2
fifo_4: read_slang -D FORMAL -D SYNTHESIS alr_fifo.sv fv_cabac_join_fifo.sv --top fv_cabac_join_fifo -G DEPTH=4
fifo_8: read_slang -D FORMAL -D SYNTHESIS alr_fifo.sv fv_cabac_join_fifo.sv --top fv_cabac_join_fifo -G DEPTH=8
fifo_16: read_slang -D FORMAL -D SYNTHESIS alr_fifo.sv fv_cabac_join_fifo.sv --top fv_cabac_join_fifo -G DEPTH=16
front: read_slang -D FORMAL -D SYNTHESIS -D JOIN_SAFETY alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_in.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_in.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_feed.sv fv_cabac_join_front.sv --top fv_cabac_join_front
desc: read_slang -D FORMAL -D SYNTHESIS -D JOIN_SAFETY alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_out.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_in.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_join_desc.sv --top fv_cabac_join_desc
desc_bound: read_slang -D FORMAL -D SYNTHESIS -D JOIN_PROGRESS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_out.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_in.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_join_desc.sv --top fv_cabac_join_desc -G DEADLINE=25
hold: read_slang -D FORMAL -D SYNTHESIS -D JOIN_SAFETY -D JOIN_INPUTS_PROVED alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_out.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_out.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_join_hold.sv --top fv_cabac_join_hold
hold_facts: read_slang -D FORMAL -D SYNTHESIS -D JOIN_SAFETY -D JOIN_INPUTS_PROVED -D HOLD_RANK -D HOLD_FACTS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_out.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_out.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_join_hold.sv --top fv_cabac_join_hold -G HOLD_WORDS=16
hold_rank: read_slang -D FORMAL -D SYNTHESIS -D JOIN_SAFETY -D JOIN_INPUTS_PROVED -D HOLD_RANK -D HOLD_FACTS_PROVED alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_out.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_out.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_join_hold.sv --top fv_cabac_join_hold -G HOLD_WORDS=16
hold_full: read_slang -D FORMAL -D SYNTHESIS -D JOIN_PROGRESS alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_out.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_out.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_join_hold.sv --top fv_cabac_join_hold -G STALLS=24 -G DEADLINE=255
front_count: read_slang -D FORMAL -D SYNTHESIS -D JOIN_PROGRESS -D JOIN_SAFETY -D JOIN_INPUTS_PROVED -D JOIN_RANK -D JOIN_RANK_COUNT alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_in.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_in.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_feed.sv fv_cabac_join_front.sv --top fv_cabac_join_front
front_move: read_slang -D FORMAL -D SYNTHESIS -D JOIN_PROGRESS -D JOIN_SAFETY -D JOIN_INPUTS_PROVED -D JOIN_RANK -D JOIN_RANK_MOVE alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_in.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_in.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_feed.sv fv_cabac_join_front.sv --top fv_cabac_join_front
front_rank: read_slang -D FORMAL -D SYNTHESIS -D JOIN_PROGRESS -D JOIN_SAFETY -D JOIN_INPUTS_PROVED -D JOIN_RANK alr_pkg.sv alr_cabac_hpc_pkg.sv alr_cabac_pkg.sv alr_fifo.sv alr_ram_sp.sv fv_cabac_join_hpc.sv alr_cabac_front.sv fv_cabac_join_merge_in.sv fv_cabac_join_low.sv fv_cabac_join_emit.sv fv_cabac_join_pack_in.sv alr_cabac_hold.sv alr_cabac.sv fv_cabac_feed.sv fv_cabac_join_front.sv --top fv_cabac_join_front
rank: chformal -assert -remove a:src=fv_cabac_join_hpc.sv*
prep
flatten
memory_map
opt -fast

[files]
../../../rtl/pkg/alr_pkg.sv
../../../rtl/cabac/alr_cabac_hpc_pkg.sv
../../../rtl/cabac/alr_cabac_pkg.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_ram_sp.sv
../../../rtl/cabac/alr_cabac_front.sv
../../../rtl/cabac/alr_cabac_hold.sv
../../../rtl/cabac/alr_cabac.sv
fv_cabac_join_hpc.sv
fv_cabac_join_merge_in.sv
fv_cabac_join_merge_out.sv
fv_cabac_join_low.sv
fv_cabac_join_emit.sv
fv_cabac_join_pack_in.sv
fv_cabac_join_pack_out.sv
fv_cabac_feed.sv
fv_cabac_join_fifo.sv
fv_cabac_join_front.sv
fv_cabac_join_desc.sv
fv_cabac_join_hold.sv
