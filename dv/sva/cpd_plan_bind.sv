// =============================================================================
// cpd_plan_bind.sv : binds the test-plan cover points to the top
// =============================================================================

bind cpd_top cpd_plan_chk u_plan_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (u_regs.cfg_bus.cfg),
    .seq_state      (u_regs.cfg_bus.seq_state),
    .restart        (u_regs.cfg_bus.restart),
    .irq_status     (u_regs.irq_status_q),
    .events         (u_regs.cfg_bus.fe_events | u_regs.cfg_bus.ts_events |
                     u_regs.cfg_bus.fft_events | u_regs.cfg_bus.pilot_events |
                     u_regs.cfg_bus.acq_events | u_regs.cfg_bus.loop_events |
                     u_regs.cfg_bus.est_events | u_regs.cfg_bus.meas_events |
                     u_regs.cfg_bus.fmt_events),
    .ts_status      (u_regs.cfg_bus.ts_status),
    .fft_status     (u_regs.cfg_bus.fft_status),
    .paddr          (paddr),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pwdata         (pwdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .int_valid      (u_loop.loop.int_valid),
    .slip_valid     (u_loop.loop.slip_valid),
    .slip_late      (u_loop.loop.slip_late),
    .release_valid  (u_fft.release_bus.valid),
    .release_ready  (u_fft.release_bus.ready),
    .release_drop   (u_fft.release_bus.drop),
    .release_desc   (u_fft.release_bus.desc),
    .cir_valid      (u_fft.cir.cir_valid),
    .cir_ready      (u_fft.cir.cir_ready),
    .cir_last       (u_fft.cir.cir_last),
    .cir_abort      (u_fft.cir.cir_abort),
    .window_req     (u_regs.rdwin.req),
    .window_space   (u_regs.rdwin.space),
    .mer_evaluating (u_meas.mer_evaluating),
    .echo_evaluating(u_meas.echo_evaluating),
    .cells_valid    (u_fmt.cells.valid),
    .cells_ready    (u_fmt.cells.ready),
    .cells_cls      (u_fmt.cells.cls),
    .cells_span     (u_fmt.cells.span),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready)
);
