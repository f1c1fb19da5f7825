// =============================================================================
// cpd_lock_bind.sv : binds the lock detector checker
// =============================================================================

bind cpd_meas_lock cpd_lock_chk u_lock_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .manual         (cfg_bus.cfg.manual),
    .seq_state      (cfg_bus.seq_state),
    .restart        (cfg_bus.restart),
    .judge          (judge),
    .phase_judged   (phase_judged),
    .error_magnitude(error_magnitude),
    .lock_threshold (cfg_bus.cfg.lock_threshold),
    .sym_valid      (lock.sym_valid),
    .sym_preamble   (lock.sym_preamble),
    .loss_count     (cfg_bus.cfg.loss_count),
    .ratio_valid    (lock.ratio_valid),
    .lock_status    (cfg_bus.lock_status)
);
