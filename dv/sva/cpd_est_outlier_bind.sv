// =============================================================================
// cpd_est_outlier_bind.sv : binds the outlier queue checker
// =============================================================================

bind cpd_est_outlier cpd_est_outlier_chk u_outlier_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .symbol_start(symbol_start),
    .fclass      (fclass),
    .in_valid    (in_valid),
    .push        (s6_valid),
    .write_slot  (write_slot),
    .read_slot   (read_slot),
    .pending     (queue_pending),
    .queue_wr    (queue_wr),
    .queue_rd    (queue_rd),
    .out_valid   (out_valid),
    .eligible    (s6_entry.eligible),
    .stands_out  (stands_out),
    .fixed       (s6_entry.fixed),
    .forced      (forced),
    .outlier     (outlier),
    .write_back  (write_back),
    .rows_busy   (cut_step != CUT_STEP_W'(CUT_STEPS) || cut_pending != '0)
);
