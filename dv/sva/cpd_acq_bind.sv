// =============================================================================
// cpd_acq_bind.sv : binds the probe pass checker
// =============================================================================

bind cpd_acq cpd_acq_chk #(
    .LATENCY(probe.PROBE_LATENCY)
) u_acq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .idle             (state == ST_IDLE),
    .listing          (state == ST_LIST),
    .combing          (state == ST_COMB),
    .searching        (state == ST_SEARCH),
    .search_done      (search_done),
    .search_decided   (search_decided),
    .search_hypothesis(search_hypothesis),
    .int_valid        (int_valid),
    .restart          (cfg_bus.restart),
    .release_drop     (release_bus.drop),
    .release_stale    (release_bus.stale),
    .lock_valid       (lock.sym_valid),
    .preamble         (preamble),
    .decide           (decide),
    .correct          (correct),
    .manual           (cfg_bus.cfg.manual),
    .agc_geared       (cfg_bus.fe_status.agc_geared),
    .comb_tag_valid   (u_comb.tag_pipe_valid[probe.PROBE_LATENCY-1]),
    .comb_tag_probed  (u_comb.tag_pipe[probe.PROBE_LATENCY-1].probed),
    .done             (release_bus.done),
    .release_valid    (release_bus.valid),
    .release_ready    (release_bus.ready),
    .release_desc     (release_bus.desc),
    .probe_req        (probe.req),
    .rsp_valid        (probe.rsp_valid),
    .list_start       (cplist.start),
    .list_valid       (cplist.valid),
    .list_ready       (cplist.ready),
    .list_last        (cplist.last),
    .list_empty       (cplist.empty),
    .cp_valid         (cp.valid)
);
