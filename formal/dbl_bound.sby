# =============================================================================
# dbl_bound.sby
# Response bound runs of the slice
# =============================================================================

[tasks]
reach slice
bound slice
tag unit
tag_reach unit

[options]
reach: mode cover
bound: mode bmc
tag: mode prove
tag_reach: mode cover
reach: depth 26
bound: depth 33
tag_reach: depth 16
timeout 3600
vcd_sim on

[engines]
~tag: smtbmc bitwuzla
tag: abc pdr

[script]
reach: read_slang -f files.f --top dbl_formal_top -G MEM_LATENCY=1
bound: read_slang -f files.f --top dbl_formal_top -G MEM_LATENCY=1 -G BOUND=24
slice: prep -top dbl_formal_top
unit: read_slang -f tag.f --top dbl_tag_bound_top
unit: prep -top dbl_tag_bound_top
memory_map t:$mem_v2 r:WIDTH<200 %i
# Only the checks of the bound checker and the two cover points of the
# replay and give-up paths are kept.
slice: chformal -assert -remove dbl_formal_top/* dbl_formal_top/g_bound.u_bound.* %d
slice: chformal -cover -remove dbl_formal_top/* dbl_formal_top/g_bound.u_bound.* %d dbl_formal_top/c_replay_primary %d dbl_formal_top/c_give_up %d

[files]
files.f
tag.f
rtl/dbl_pkg.sv          ../rtl/dbl_pkg.sv
rtl/lib/dbl_fifo.sv     ../rtl/lib/dbl_fifo.sv
rtl/dbl_ingress_pool.sv   ../rtl/dbl_ingress_pool.sv
rtl/dbl_ingress_queue.sv  ../rtl/dbl_ingress_queue.sv
rtl/dbl_ingress_credit.sv ../rtl/dbl_ingress_credit.sv
rtl/dbl_ingress_arb.sv    ../rtl/dbl_ingress_arb.sv
rtl/dbl_ingress_out.sv    ../rtl/dbl_ingress_out.sv
rtl/dbl_ingress.sv      ../rtl/dbl_ingress.sv
rtl/dbl_idx_refresh.sv  ../rtl/dbl_idx_refresh.sv
rtl/dbl_idx.sv          ../rtl/dbl_idx.sv
rtl/dbl_tag_ram.sv      ../rtl/dbl_tag_ram.sv
rtl/dbl_tag_cmp.sv      ../rtl/dbl_tag_cmp.sv
rtl/dbl_tag_conf.sv     ../rtl/dbl_tag_conf.sv
rtl/dbl_tag_dec.sv      ../rtl/dbl_tag_dec.sv
rtl/dbl_tag.sv          ../rtl/dbl_tag.sv
rtl/dbl_repl_draw.sv    ../rtl/dbl_repl_draw.sv
rtl/dbl_repl_meta.sv    ../rtl/dbl_repl_meta.sv
rtl/dbl_repl_count.sv   ../rtl/dbl_repl_count.sv
rtl/dbl_repl_exec.sv    ../rtl/dbl_repl_exec.sv
rtl/dbl_repl.sv         ../rtl/dbl_repl.sv
rtl/dbl_mshr_chain.sv   ../rtl/dbl_mshr_chain.sv
rtl/dbl_mshr_wait.sv    ../rtl/dbl_mshr_wait.sv
rtl/dbl_mshr_read.sv    ../rtl/dbl_mshr_read.sv
rtl/dbl_mshr_cmd.sv     ../rtl/dbl_mshr_cmd.sv
rtl/dbl_mshr_retire.sv  ../rtl/dbl_mshr_retire.sv
rtl/dbl_mshr_trk.sv     ../rtl/dbl_mshr_trk.sv
rtl/dbl_mshr_wbb.sv     ../rtl/dbl_mshr_wbb.sv
rtl/dbl_mshr.sv         ../rtl/dbl_mshr.sv
rtl/dbl_data_rsp.sv     ../rtl/dbl_data_rsp.sv
rtl/dbl_data.sv         ../rtl/dbl_data.sv
rtl/dbl_csr_walk.sv     ../rtl/dbl_csr_walk.sv
rtl/dbl_csr.sv          ../rtl/dbl_csr.sv
rtl/dbl_top.sv          ../rtl/dbl_top.sv
formal/dbl_formal_pkg.sv  dbl_formal_pkg.sv
formal/lib/dbl_ram_sp.sv  lib/dbl_ram_sp.sv
formal/lib/dbl_ram_2p.sv  lib/dbl_ram_2p.sv
formal/lib/dbl_perm.sv    lib/dbl_perm.sv
formal/dbl_formal_bound.sv  dbl_formal_bound.sv
formal/dbl_formal_part.sv   dbl_formal_part.sv
formal/dbl_formal_top.sv  dbl_formal_top.sv
formal/dbl_tag_bound_top.sv  dbl_tag_bound_top.sv
