+incdir+dv/tests
dv/model/dbl_ref_pkg.sv
dv/tb/dbl_tb_if.sv
dv/tb/dbl_stats_pkg.sv
dv/tb/dbl_tb_pkg.sv
dv/tb/dbl_axi_mem.sv
dv/tb/dbl_trk_mon.sv
dv/tb/dbl_stats_mon.sv
dv/tb/dbl_data_probe.sv
dv/tb/dbl_tb.sv
dv/tb/dbl_props.sv
