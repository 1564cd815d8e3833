# =============================================================================
# dbl_wbb.sby
# Write-back reservation proof of the buffer
# =============================================================================

[tasks]
order
counts
bmc
bound
reach

[options]
order: mode prove
order: depth 2
counts: mode prove
counts: depth 2
bmc: mode bmc
bmc: depth 20
bound: mode bmc
bound: depth 30
reach: mode cover
reach: depth 16
timeout 1800

[engines]
order: smtbmc yices
counts: smtbmc yices
bmc: abc bmc3
bound: abc bmc3
reach: smtbmc yices

[script]
~bound: read_slang -f wbb.f --top dbl_wbb_formal_top
bound: read_slang -f wbb.f --top dbl_wbb_formal_top -G MEM_LATENCY=1 -G ROUND_TRIP=8
prep -top dbl_wbb_formal_top
memory_map
opt -fast

# Wait lists and the hand-off order
order: chformal -assert -remove c:* c:a_lists c:a_handoff_order %u %d

# Counts, on the wait list invariants that order proves
counts: chformal -remove c:a_handoff_order c:a_w_after_aw c:a_b_pend
counts: chformal -assert2assume c:a_lists

# Agreement of the memory model with the buffer
bmc: chformal -assert -remove c:* c:a_w_after_aw c:a_b_pend %u %d

# Service bound and round trip only
bound: chformal -assert -remove c:* c:g_live.* c:g_bound.* %u %d

[files]
wbb.f
rtl/dbl_pkg.sv                ../rtl/dbl_pkg.sv
rtl/lib/dbl_fifo.sv           ../rtl/lib/dbl_fifo.sv
formal/lib/dbl_ram_2p.sv      lib/dbl_ram_2p.sv
rtl/dbl_mshr_wbb.sv           ../rtl/dbl_mshr_wbb.sv
rtl/dbl_mshr_resv.sv          ../rtl/dbl_mshr_resv.sv
formal/dbl_resv_check.sv      dbl_resv_check.sv
formal/dbl_wbb_formal_top.sv  dbl_wbb_formal_top.sv
