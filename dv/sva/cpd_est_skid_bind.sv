// =============================================================================
// cpd_est_skid_bind.sv : binds the register stage checker
// =============================================================================

bind cpd_est_skid cpd_est_skid_chk #(
    .WIDTH(WIDTH)
) u_est_skid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid)
);
