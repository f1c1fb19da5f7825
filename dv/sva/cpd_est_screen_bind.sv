// =============================================================================
// cpd_est_screen_bind.sv : binds the segment-end screen checker
// =============================================================================

bind cpd_est_screen cpd_est_screen_chk u_screen_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .symbol_start(symbol_start),
    .start       (start),
    .busy        (busy),
    .done        (done),
    .right       (right),
    .held        (held),
    .pilots      (pilots),
    .edge_valid  (edge_valid),
    .edge_phase  (edge_phase),
    .edge_value  (edge_value)
);
