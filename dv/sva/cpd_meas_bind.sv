// =============================================================================
// cpd_meas_bind.sv : binds the measurement checker
// =============================================================================

bind cpd_meas cpd_meas_chk u_meas_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .window_req       (rdwin.req),
    .window_valid     (rdwin.rsp_valid),
    .cell_take        (cells.valid && cells.ready),
    .cell_first       (cells.first),
    .cell_span        (cells.span),
    .mer_evaluating   (mer_evaluating),
    .accumulating     (accumulating),
    .echo_evaluating  (echo_evaluating),
    .echo_accumulating(echo_accumulating),
    .cir_valid        (cir.cir_valid),
    .cir_ready        (cir.cir_ready),
    .cir_last         (cir.cir_last),
    .cir_abort        (cir.cir_abort),
    .cir_bin          (cir.cir_bin),
    .mer_event        (mer_event),
    .ingress_event    (ingress_event)
);
