// 128 KB build with the RAM wrappers on their macro path. SYNTHESIS also
// leaves out the assertions of the RTL, which the layout build keeps.
+define+SYNTHESIS
-f rtl/dbl_layout.f
-f dv/macros/dbl_macros.f
