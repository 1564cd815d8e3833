# =============================================================================
# dbl_bound.sby
# Response bound runs of the slice
# =============================================================================

[tasks]
reach slice
bound slice
loaded slice lean
tag unit
tag_reach unit

[options]
reach: mode cover
bound: mode bmc
loaded: mode bmc
tag: mode prove
tag_reach: mode cover
reach: depth 26
bound: depth 33
loaded: depth 52
tag_reach: depth 16
timeout 3600
vcd_sim on

[engines]
tag: abc pdr
~tag:
lean: abc bmc3
~lean: smtbmc bitwuzla
--

[script]
reach: read_slang -f files.f --top dbl_formal_top -G MEM_LATENCY=1
bound: read_slang -f files.f --top dbl_formal_top -G MEM_LATENCY=1 -G BOUND=24
loaded: read_slang -f files.f --top dbl_formal_top -G MEM_LATENCY=1 -G BOUND=40
slice: prep -top dbl_formal_top
# Data RAMs cut, as in dbl_formal.sby
lean: cutpoint t:$mem_v2 dbl_formal_top/u_dut.u_data.g_bank* dbl_formal_top/u_dut.u_data.bank_line_r dbl_formal_top/u_dut.u_data.u_hold.* dbl_formal_top/u_dut.u_ingress.u_pool.g_pool* dbl_formal_top/u_dut.u_mshr.u_wbb.u_ram.* %u %u %u %u %i
unit: read_slang -f tag.f --top dbl_tag_bound_top
unit: prep -top dbl_tag_bound_top
~lean: memory_map t:$mem_v2 r:WIDTH<200 %i
lean: memory_map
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
rtl/dbl_ingress_replay.sv ../rtl/dbl_ingress_replay.sv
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
rtl/dbl_mshr_step.sv    ../rtl/dbl_mshr_step.sv
rtl/dbl_mshr_ent.sv     ../rtl/dbl_mshr_ent.sv
rtl/dbl_mshr_wbb.sv     ../rtl/dbl_mshr_wbb.sv
rtl/dbl_mshr_resv.sv    ../rtl/dbl_mshr_resv.sv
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
formal/dbl_draw_check.sv    dbl_draw_check.sv
formal/dbl_formal_bound.sv  dbl_formal_bound.sv
formal/dbl_formal_part.sv   dbl_formal_part.sv
formal/dbl_formal_top.sv  dbl_formal_top.sv
formal/dbl_tag_bound_top.sv  dbl_tag_bound_top.sv
