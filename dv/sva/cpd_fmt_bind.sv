// =============================================================================
// cpd_fmt_bind.sv : binds the formatter checker
// =============================================================================

bind cpd_fmt cpd_fmt_chk u_fmt_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dp_rst_n     (dp_rst_n),
    .cells_valid  (cells.valid),
    .cells_ready  (cells.ready),
    .cells_first  (cells.first),
    .cells_last   (cells.last),
    .cells_span   (cells.span),
    .cells_data   ({cells.q, cells.i}),
    .cells_weight (cells.weight),
    .cells_cls    (cells.cls),
    .desc_preamble(cells.desc.preamble),
    .desc_seq     (cells.desc.seq),
    .window_start (cfg_bus.cfg.window_start),
    .level        (level),
    .hand_valid   (hand_valid),
    .hand_closed  (hand_closed),
    .write_en     (write_en),
    .write_ptr    (write_ptr),
    .read_issue   (read_issue),
    .read_ptr     (read_ptr),
    .read_pending (read_pending),
    .tag_count    (tag_count),
    .first_kept   (first_kept),
    .tag_pop      (tag_pop),
    .pf_count     (pf_count),
    .pf_pop       (pf_pop),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .symbol_event (cfg_bus.fmt_events[cpd_pkg::EV_SYMBOL])
);
