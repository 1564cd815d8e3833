// =============================================================================
// files.f
// Extra sources of the permutation testbench
// =============================================================================

rtl/dbl_idx.sv
+incdir+dv/unit
