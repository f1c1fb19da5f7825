// =============================================================================
// cpd_fe_bind.sv : binds the front-end checker
// =============================================================================

bind cpd_fe cpd_fe_chk u_fe_chk (
    .clk            (clk),
    .rst_n          (chain_rst_n),
    .in_valid       (in.valid),
    .rate_valid     (rate_valid),
    .rate_drop      (rate_drop),
    .iq_valid       (iq_valid),
    .trig_valid     (trig_valid),
    .mix_valid      (mix_valid),
    .interp_valid   (interp_valid),
    .out_valid      (out.valid),
    .fire           (fire),
    .fire_q         (u_farrow.fire_q),
    .branch_run     (u_farrow.branch_run),
    .branch         (u_farrow.branch),
    .step           (u_timing.step),
    .post_new       (u_timing.post_new),
    .post_late      (u_timing.post_late),
    .post_pending   (u_timing.post_pending),
    .post_armed     (u_timing.post_armed),
    .post_index     (u_timing.post_index),
    .post_age       (u_timing.post_age),
    .post_step      (u_timing.post_step),
    .restart_new    (u_timing.restart_new),
    .restart_late   (u_timing.restart_late),
    .restart_age    (u_timing.restart_age),
    .out_count      (u_timing.out_count),
    .agc_level_valid(u_agc.level_valid),
    .agc_step_valid (u_agc.step_valid),
    .agc_override   (cfg_bus.cfg.agc_override),
    .agc_gain       (agc_gain),
    .iq_gain        (iq_gain),
    .events         (cfg_bus.fe_events)
);
