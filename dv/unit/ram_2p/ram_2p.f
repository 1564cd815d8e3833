// Wrapper macro path with the macro models
+define+SYNTHESIS
-f dv/macros/dbl_macros.f
dv/unit/ram_2p/dbl_ram_2p_bench.sv
