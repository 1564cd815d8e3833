rtl/dbl_pkg.sv
rtl/lib/dbl_perm.sv
rtl/dbl_repl_draw.sv
formal/dbl_draw_check.sv
formal/dbl_draw_formal_top.sv
