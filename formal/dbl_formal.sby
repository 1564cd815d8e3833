# =============================================================================
# dbl_formal.sby
# Bounded checks and induction runs of the slice properties
# =============================================================================

[tasks]
safety
deep
bound
bound_slow
reach
pdr
induct
invariants

[options]
safety: mode bmc
deep: mode bmc
bound: mode bmc
bound_slow: mode bmc
reach: mode cover
pdr: mode prove
induct: mode prove
invariants: mode bmc
safety: depth 20
deep: depth 30
bound: depth 20
bound_slow: depth 20
reach: depth 36
induct: depth 3
invariants: depth 20
timeout 3600

[engines]
~pdr: smtbmc bitwuzla
pdr: abc pdr

[script]
safety: read_slang -f files.f --top dbl_formal_top
deep: read_slang -f files.f --top dbl_formal_top
reach: read_slang -f files.f --top dbl_formal_top
bound: read_slang -f files.f --top dbl_formal_top -G MEM_LATENCY=1 -G BOUND=12
bound_slow: read_slang -f files.f --top dbl_formal_top -G MEM_LATENCY=3 -G BOUND=16
pdr: read_slang -f files.f --top dbl_formal_top
induct: read_slang -f files.f --top dbl_formal_top -G INDUCT=1 -G BIJECTION_ONLY=1
invariants: read_slang -f files.f --top dbl_formal_top -G INDUCT=1
prep -top dbl_formal_top
memory_map t:$mem_v2 r:WIDTH<200 %i

[files]
files.f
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
rtl/dbl_tag.sv          ../rtl/dbl_tag.sv
rtl/dbl_repl_draw.sv    ../rtl/dbl_repl_draw.sv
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
formal/dbl_formal_part.sv dbl_formal_part.sv
formal/dbl_formal_top.sv  dbl_formal_top.sv
