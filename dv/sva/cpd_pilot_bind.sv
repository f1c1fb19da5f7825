// =============================================================================
// cpd_pilot_bind.sv : binds the pilot generator checker
// =============================================================================

bind cpd_pilot cpd_pilot_chk u_pilot_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_ready(table_ready),
    .req_valid  ({emit.req_valid, arrive.req_valid}),
    .req_ready  ({emit.req_ready, arrive.req_ready}),
    .valid      ({emit.valid, arrive.valid}),
    .ready      ({emit.ready, arrive.ready}),
    .cls        ({emit.cls, arrive.cls}),
    .sign       ({emit.sign, arrive.sign}),
    .span       ({emit.span, arrive.span}),
    .last       ({emit.last, arrive.last}),
    .class_count({u_walk_emit.class_count, u_walk_arrive.class_count}),
    .class_push ({u_walk_emit.advance, u_walk_arrive.advance}),
    .class_pop  ({u_walk_emit.class_pop, u_walk_arrive.class_pop}),
    .s0_req     ({s0_emit.req, s0_arrive.req}),
    .s0_gnt     ({s0_emit.gnt, s0_arrive.gnt}),
    .s0_addr    ({s0_emit.addr, s0_arrive.addr}),
    .word_count ({u_walk_emit.word_count, u_walk_arrive.word_count}),
    .in_flight  ({u_walk_emit.in_flight, u_walk_arrive.in_flight}),
    .list_valid (cplist.valid),
    .list_ready (cplist.ready),
    .list_span  (cplist.span),
    .list_sign  (cplist.sign),
    .list_last  (cplist.last),
    .list_empty (cplist.empty)
);
