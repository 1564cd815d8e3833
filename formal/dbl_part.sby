# =============================================================================
# dbl_part.sby
# Partition property of installs on the slice
# =============================================================================

[tasks]
bmc
quiet_bmc
cut_induct
free_bitmap
cut_reach
reach

[options]
bmc: mode bmc
bmc: depth 20
quiet_bmc: mode bmc
quiet_bmc: depth 14
cut_induct: mode prove
cut_induct: depth 3
free_bitmap: mode bmc
free_bitmap: depth 18
free_bitmap: skip 12
cut_reach: mode cover
cut_reach: depth 24
reach: mode cover
reach: depth 24
timeout 1800

[engines]
bmc: smtbmc bitwuzla
quiet_bmc: smtbmc bitwuzla
cut_induct: smtbmc yices
free_bitmap: smtbmc bitwuzla
cut_reach: smtbmc yices
reach: smtbmc bitwuzla

[script]
~free_bitmap: read_slang -f files.f --top dbl_formal_top -G PARTS=1 -G PARTITION_ONLY=1
free_bitmap: read_slang -f files.f --top dbl_formal_top -G PARTS=0 -G PARTITION_ONLY=1
# Units that cannot name the evicted entry are cut at the tag stage's ports
# Covers of the other checkers would only grow the proofs
cut_induct: chformal -cover -remove
quiet_bmc: chformal -cover -remove
free_bitmap: chformal -cover -remove
bmc: chformal -cover -remove
cut_induct: script cut.ys
quiet_bmc: script cut.ys
free_bitmap: script cut.ys
cut_reach: script cut.ys
cut_reach: chformal -cover -remove c:* c:u_part.* %d
reach: chformal -cover -remove c:* c:u_part.* %d
free_bitmap: cutpoint w:u_dut.part_bitmap
free_bitmap: chformal -remove c:u_part.g_invariants.* c:u_dut.u_repl.u_draw.u_check.*
# A hit that appears while the conflict engine runs waits for it, so the
# induction needs no assumption on the engine
cut_induct: chformal -remove c:u_part.g_checks.a_conf_miss
cut_induct: chformal -assert2assume c:u_part.g_checks.g_scope.a_scope_split
# Lookups of every partition are proved, so the scope of the script domains
# is not assumed
cut_induct: chformal -remove c:u_part.g_checks.g_scope.a_scope_parts c:u_part.g_invariants.g_script.a_inv_parts
cut_reach: chformal -assert2assume c:u_part.g_checks.a_conf_miss c:u_part.g_checks.g_scope.*
free_bitmap: chformal -assert2assume c:u_part.g_checks.a_conf_quiet
free_bitmap: chformal -remove c:u_part.g_checks.a_conf_miss
quiet_bmc: chformal -assert2assume c:u_part.g_checks.a_conf_miss c:u_part.g_checks.g_scope.a_scope_parts
quiet_bmc: chformal -remove c:u_part.g_invariants.* c:u_dut.u_repl.u_draw.u_check.* c:u_part.g_checks.a_install_region c:u_part.g_checks.a_draw_region c:u_part.g_checks.g_scope.a_scope_split
bmc: chformal -remove c:u_part.g_checks.g_scope.a_scope_split
reach: chformal -remove c:u_part.g_checks.g_scope.a_scope_split
prep -top dbl_formal_top
memory_map t:$mem_v2 r:WIDTH<200 %i

[files]
files.f
cut.ys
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
