// Testbench of the synthesized 128 KB slice. The netlist, the cell models
// and the macro models are added by the make target.
+incdir+dv/tests
+define+DBL_CFG_LAYOUT
+define+DBL_NETLIST
rtl/dbl_pkg.sv
dv/model/dbl_ref_pkg.sv
dv/tb/dbl_tb_if.sv
dv/tb/dbl_stats_pkg.sv
dv/tb/dbl_tb_pkg.sv
dv/tb/dbl_axi_mem.sv
dv/gls/dbl_gls_check.sv
dv/tb/dbl_tb.sv
