// =============================================================================
// cpd_gate_trace_bind.sv : binds the port trace to the top
// =============================================================================

bind cpd_top cpd_gate_trace u_gate_trace (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .in_valid     (in_valid),
    .in_i         (in_i),
    .in_q         (in_q),
    .inst_id      (inst_id),
    .irq          (irq),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
);
