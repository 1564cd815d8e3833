// Wrapper macro path with the macro models
+define+SYNTHESIS
-f dv/macros/dbl_macros.f
+incdir+dv/unit
dv/unit/dbl_ram_bench.sv
