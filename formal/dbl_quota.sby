# =============================================================================
# dbl_quota.sby
# Tracker quota proof of the read issue unit
# =============================================================================

[tasks]
prove
counts
starve
induct
bmc
reach

[options]
prove: mode prove
counts: mode prove
counts: depth 3
starve: mode prove
starve: depth 2
induct: mode prove
induct: depth 3
bmc: mode bmc
bmc: depth 14
reach: mode cover
reach: depth 12
timeout 1800

[engines]
prove: abc pdr
counts: smtbmc yices
starve: smtbmc yices
induct: smtbmc yices
bmc: abc bmc3
reach: smtbmc yices

[script]
read_slang -f quota.f --top dbl_quota_formal_top
prep -top dbl_quota_formal_top
# The counts, the age order and the reserve without the wait check
counts: chformal -remove c:u_read.u_quota_check.a_quota_no_starve
# The wait check alone, on the invariants that counts proves
starve: chformal -assert2assume c:u_read.u_quota_check.a_quota_counts
starve: chformal -assert2assume c:u_read.u_quota_check.a_quota_order
starve: chformal -assert2assume c:u_read.u_quota_check.a_quota_rows
starve: chformal -assert2assume c:u_read.u_quota_check.a_quota_flags
starve: chformal -assert2assume c:u_read.u_quota_check.a_quota_reserve

[files]
quota.f
rtl/dbl_pkg.sv                  ../rtl/dbl_pkg.sv
rtl/dbl_mshr_read.sv            ../rtl/dbl_mshr_read.sv
formal/dbl_quota_check.sv       dbl_quota_check.sv
formal/dbl_quota_formal_top.sv  dbl_quota_formal_top.sv
