// =============================================================================
// cpd_fe_dc_hold_bind.sv : binds the DC hold checker
// =============================================================================

bind cpd_fe_dc_hold cpd_fe_dc_hold_chk u_hold_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .boundary_framed(boundary_framed),
    .boundary_base  (boundary_base),
    .sample_index   (sample_index),
    .guard_pending  (guard_pending),
    .hold           (hold),
    .entry_added    (entry_added),
    .zone           (zone),
    .age            (age)
);
