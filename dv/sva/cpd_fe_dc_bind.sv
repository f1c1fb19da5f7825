// =============================================================================
// cpd_fe_dc_bind.sv : binds the DC report checker
// =============================================================================

bind cpd_fe_dc_ratio cpd_fe_dc_chk u_dc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .two_d       (two_d),
    .report_valid(report_valid),
    .busy        (busy),
    .update_pending(update_pending),
    .drop_busy   (drop_busy),
    .drop_full   (drop_full),
    .drop_late   (drop_late),
    .head_due    (head_due),
    .armed       (armed),
    .apply       (apply),
    .lookup_base (judge_base),
    .sample_index(sample_index)
);
