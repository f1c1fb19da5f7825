// =============================================================================
// cpd_dv_pkg.sv : stimulus state shared with the checkers
// =============================================================================

package cpd_dv_pkg;

  // Gaps and jumps of the signal that the sample source has reached
  int unsigned signal_breaks = 0;

  // The lock checker's phase bound is off from a break to the next restart
  bit          phase_bound_exempt = 0;

endpackage
