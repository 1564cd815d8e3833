# =============================================================================
# dbl_formal.sby
# Bounded checks and induction runs of the slice
# =============================================================================

[tasks]
safety deep: lean aig
reach_hit reach_evict reach_writeback reach_release: lean aig witness
reach_replay_hit: lean aig witness late
reach_primary_busy: lean aig witness
pdr induct: lean
invariants: lean aig

[options]
safety: mode bmc
deep: mode bmc
pdr: mode prove
induct: mode prove
invariants: mode bmc
witness: mode bmc
safety: depth 28
deep: depth 34
induct: depth 3
invariants: depth 32
witness: depth 40
witness: expect fail
timeout 3600

[engines]
~late:
aig: abc bmc3
--
late: abc bmc3 -S 30
pdr: abc pdr
~aig:
~pdr: smtbmc bitwuzla
--

[script]
safety: read_slang -f files.f --top dbl_formal_top -G PAST_HOLDS=1
deep: read_slang -f files.f --top dbl_formal_top -G PAST_HOLDS=1
reach_hit: read_slang -f files.f --top dbl_formal_top -G REACH=1 -G PAST_HOLDS=1
reach_evict: read_slang -f files.f --top dbl_formal_top -G REACH=2 -G PAST_HOLDS=1
reach_writeback: read_slang -f files.f --top dbl_formal_top -G REACH=3 -G PAST_HOLDS=1
reach_release: read_slang -f files.f --top dbl_formal_top -G REACH=4 -G PAST_HOLDS=1
reach_replay_hit: read_slang -f files.f --top dbl_formal_top -G REACH=5 -G PAST_HOLDS=1
reach_primary_busy: read_slang -f files.f --top dbl_formal_top -G REACH=11
pdr: read_slang -f files.f --top dbl_formal_top
induct: read_slang -f files.f --top dbl_formal_top -G INDUCT=1 -G BIJECTION_ONLY=1
invariants: read_slang -f files.f --top dbl_formal_top -G INDUCT=1
prep -top dbl_formal_top

# The draw unit invariants are proved by dbl_draw.sby
chformal -remove c:u_dut.u_repl.u_draw.u_check.*

# Data RAMs cut, none of their bits reaches a check
lean: cutpoint t:$mem_v2 dbl_formal_top/u_dut.u_data.g_bank* dbl_formal_top/u_dut.u_data.bank_line_r dbl_formal_top/u_dut.u_data.u_hold.* dbl_formal_top/u_dut.u_ingress.u_pool.g_pool* dbl_formal_top/u_dut.u_mshr.u_wbb.u_ram.* %u %u %u %u %i
~aig: memory_map t:$mem_v2 r:WIDTH<200 %i

# Every RAM in flops, so that witness traces name their initial words
aig: memory_map

# Witness runs check the reach event alone
witness: chformal -assert -remove t:$check dbl_formal_top/g_reach.a_reach %d

[files]
files.f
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
