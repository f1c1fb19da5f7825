// =============================================================================
// cpd_top_bind.sv : stream checker bound to the top output
// =============================================================================

bind cpd_top cpd_axis_chk u_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tuser (m_axis_tuser),
    .tlast (m_axis_tlast)
);
