+define+DBL_CFG_FORMAL
rtl/dbl_pkg.sv
rtl/lib/dbl_fifo.sv
formal/lib/dbl_ram_2p.sv
rtl/dbl_mshr_wbb.sv
rtl/dbl_mshr_resv.sv
formal/dbl_resv_check.sv
formal/dbl_wbb_formal_top.sv
