+define+DBL_CFG_FORMAL
rtl/dbl_pkg.sv
formal/lib/dbl_ram_sp.sv
rtl/dbl_tag_ram.sv
rtl/dbl_tag_cmp.sv
rtl/dbl_tag_conf.sv
rtl/dbl_tag_dec.sv
rtl/dbl_tag.sv
formal/dbl_tag_bound_top.sv
