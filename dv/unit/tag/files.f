+define+DBL_CFG_LAYOUT
+define+DBL_TAG_PIN
+incdir+dv/unit/tag
rtl/dbl_tag_ram.sv
rtl/dbl_tag_cmp.sv
rtl/dbl_tag_conf.sv
rtl/dbl_tag_dec.sv
rtl/dbl_tag.sv
