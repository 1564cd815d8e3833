+define+DBL_CFG_FORMAL
rtl/dbl_pkg.sv
rtl/dbl_mshr_read.sv
formal/dbl_quota_check.sv
formal/dbl_quota_formal_top.sv
