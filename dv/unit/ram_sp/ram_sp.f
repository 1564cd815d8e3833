// Wrapper macro path with the macro models
+define+SYNTHESIS
-f dv/macros/dbl_macros.f
dv/unit/ram_sp/dbl_ram_sp_bench.sv
