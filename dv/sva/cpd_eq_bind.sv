// =============================================================================
// cpd_eq_bind.sv : binds the equalizer checker
// =============================================================================

bind cpd_eq cpd_eq_chk #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_eq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in.valid),
    .in_ready  (in.ready),
    .out_valid (out.valid),
    .out_ready (out.ready),
    .out_i     (out.i),
    .out_q     (out.q),
    .out_weight(out.weight),
    .out_erased(out.erased),
    .out_span  (out.span),
    .out_last  (out.last),
    .committed (committed),
    .fifo_push (u_fifo.push),
    .fifo_pop  (u_fifo.pop),
    .fifo_count(u_fifo.count)
);
