// =============================================================================
// cover.f
// Cover monitor of the coverage builds
// =============================================================================
dv/tb/dbl_cov.sv
