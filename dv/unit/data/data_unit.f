+define+DBL_CFG_FORMAL
rtl/dbl_data_rsp.sv
