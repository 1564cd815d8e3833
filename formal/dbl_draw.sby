# =============================================================================
# dbl_draw.sby
# Unbounded proof that victims stay in the partition
# =============================================================================

[tasks]
formal
layout
full
reach

[options]
~reach: mode prove
reach: mode cover
depth 8
timeout 3600

[engines]
smtbmc yices

[script]
formal: read_slang -D DBL_CFG_FORMAL -f draw.f --top dbl_draw_formal_top
reach: read_slang -D DBL_CFG_FORMAL -f draw.f --top dbl_draw_formal_top
layout: read_slang -D DBL_CFG_LAYOUT -f draw.f --top dbl_draw_formal_top
full: read_slang -f draw.f --top dbl_draw_formal_top
prep -top dbl_draw_formal_top

[files]
draw.f
rtl/dbl_pkg.sv                 ../rtl/dbl_pkg.sv
rtl/lib/dbl_perm.sv            ../rtl/lib/dbl_perm.sv
rtl/dbl_repl_draw.sv           ../rtl/dbl_repl_draw.sv
formal/dbl_draw_check.sv      dbl_draw_check.sv
formal/dbl_draw_formal_top.sv  dbl_draw_formal_top.sv
