+define+DBL_CFG_LAYOUT
rtl/dbl_tag.sv
