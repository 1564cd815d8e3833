rtl/dbl_pkg.sv
rtl/lib/dbl_ram_sp.sv
rtl/lib/dbl_ram_2p.sv
rtl/lib/dbl_fifo.sv
rtl/lib/dbl_perm.sv
rtl/dbl_repl_draw.sv
rtl/dbl_repl_meta.sv
rtl/dbl_repl_count.sv
rtl/dbl_repl_exec.sv
rtl/dbl_repl.sv
dv/unit/repl/dbl_repl_tb.sv
