// =============================================================================
// dbl.vlt
// Lint waivers of the slice
// =============================================================================

`verilator_config

// Every waiver names its rule and file and gives its reason above it.
