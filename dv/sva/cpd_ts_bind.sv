// =============================================================================
// cpd_ts_bind.sv : binds the time synchronizer checker
// =============================================================================

bind cpd_ts cpd_ts_chk u_ts_chk (
    .clk            (clk),
    .rst_n          (run_rst_n),
    .sample_valid   (in.valid),
    .fftw_valid     (fftw.valid),
    .fftw_start     (fftw.start),
    .fftw_index     (fftw.index),
    .boundary       (loop.boundary),
    .bnd_framed     (loop.bnd_framed),
    .bnd_index      (loop.bnd_index),
    .bnd_next       (loop.bnd_next),
    .bnd_gi128      (loop.bnd_gi128),
    .guard_found    (status.guard_found),
    .guard_event    (guard_event),
    .ratio_done_64  (u_detect.ratio_done[0]),
    .ratio_done_128 (u_detect.ratio_done[1]),
    .ratio_start_64 (u_detect.g_ratio[0].start),
    .ratio_start_128(u_detect.g_ratio[1].start),
    .ratio_busy_64  (u_detect.g_ratio[0].u_ratio.busy),
    .ratio_busy_128 (u_detect.g_ratio[1].u_ratio.busy),
    .delay_read     (u_corr.sample_valid),
    .delay_write    (u_corr.read_stage),
    .woff           (u_framer.woff),
    .tail           (u_framer.tail),
    .event_gi128    (status.gi128),
    .phase_64       (u_framer.phase_64),
    .phase_128      (u_framer.phase_128)
);
