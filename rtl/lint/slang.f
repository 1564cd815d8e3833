// =============================================================================
// slang.f
// Options of the slang lint run
// =============================================================================

// Default warnings plus the extra group. Unused and undriven signals are left
// to Verilator -Wall, which reports them with the same lines.
-Wextra
-Werror
--error-limit=0
