// =============================================================================
// cpd_loop_bind.sv : binds the tracking loop checker
// =============================================================================

bind cpd_loop cpd_loop_chk u_loop_chk (
    .clk(clk),
    .rst_n(run_rst_n),
    .cp_valid(cp.valid),
    .cp_first(cp.first),
    .cp_last(cp.last),
    .sum_valid(sum_valid),
    .atan_busy(u_atan.running || u_atan.fold_valid),
    .coarse_busy   ((u_cpe.tag_end != '0) || u_cpe.coarse_active || u_cpe.pair_valid
                    || u_cpe.term_valid || u_cpe.screen_busy),
    .ramp_gain_late(u_cpe.u_ramp.turn_valid && cfg_bus.cfg.manual && !u_cpe.screen_gain_ready),
    .frame_load(frame_load),
    .store_busy(u_cpe.collecting || u_cpe.scan_active || u_cpe.read_valid || u_cpe.lane_valid
                || u_cpe.keep_valid || u_cpe.ramp_busy),
    .cpe_done(cpe_commit),
    .cpe_angle(cpe_value),
    .cpe_valid(loop.cpe_valid),
    .cpe(loop.cpe),
    .status_cpe(cfg_bus.loop_status.cpe),
    .manual(cfg_bus.cfg.manual),
    .apply_valid(loop.apply_valid),
    .nco_word(loop.nco_word),
    .step_corr(loop.step_corr),
    .slip_valid(loop.slip_valid),
    .post_missed(post_missed),
    .post_stopped(post_stopped),
    .phase_in_bound(phase_in_bound),
    .restart       (cfg_bus.restart),
    .loop_events(cfg_bus.loop_events)
);
