// =============================================================================
// cpd_est_terms_bind.sv : binds the hold-term checker
// =============================================================================

bind cpd_est_terms cpd_est_terms_chk u_est_terms_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .arrive        (arrive),
    .arrive_match  (arrive_match),
    .arrive_seq    (arrive_seq),
    .arrive_found  (written[arrive_seq[INDEX_W-1:0]]),
    .found_seq     (arrive_entry.seq),
    .term_valid    (formed_valid),
    .term_seq      (formed.seq),
    .start         (start),
    .start_seq     (start_seq),
    .count         (count),
    .head_seq      (head.seq),
    .entry_carrier (formed.carrier),
    .entry_distance(formed.distance),
    .entry_zone    (formed.zone),
    .zone_near     (write_entry.zone_near),
    .zone_first    (write_entry.zone_first),
    .zone_last     (write_entry.zone_last),
    .first_carrier (first_carrier)
);
