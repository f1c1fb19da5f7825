// =============================================================================
// cpd_est_terms_bind.sv : binds the hold-term checker
// =============================================================================

bind cpd_est_terms cpd_est_terms_chk u_est_terms_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .arrive      (arrive),
    .arrive_match(arrive_match),
    .arrive_seq  (arrive_seq),
    .arrive_found(written[arrive_seq[INDEX_W-1:0]]),
    .found_seq   (arrive_entry.seq),
    .term_valid  (formed_valid),
    .term_seq    (formed.seq),
    .start       (start),
    .start_seq   (start_seq),
    .count       (count),
    .head_seq    (head.seq),
    .carrier_low(formed.carrier - carrier_t'(formed.distance > 0)),
    .zone_pilot  (write_entry.zone_pilot),
    .zone_pilot_24(write_entry.zone_pilot_24),
    .zone_pilot_span(write_entry.zone_pilot_span),
    .first_carrier(first_carrier)
);
