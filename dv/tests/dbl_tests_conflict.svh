// =============================================================================
// dbl_tests_conflict.svh
// Relocation, conflict and mode tests
// =============================================================================

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_conflict_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
