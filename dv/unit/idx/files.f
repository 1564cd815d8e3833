// =============================================================================
// files.f
// Include path of the index testbench
// =============================================================================

+incdir+dv/unit
