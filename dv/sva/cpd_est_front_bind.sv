// =============================================================================
// cpd_est_front_bind.sv : binds the front end credit checker
// =============================================================================

bind cpd_est_front cpd_est_front_chk #(
    .STAGES  (PIPE_STAGES),
    .CREDITS (CREDITS),
    .CREDIT_W(CREDIT_W)
) u_est_front_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .symbol_start(symbol_start),
    .accept      (accept),
    .enable      (enable),
    .push        (stage_valid[LAST_STAGE]),
    .pop         (pop),
    .stage_valid (stage_valid),
    .credit_used (credit_used),
    .queue_count (queue_count)
);
