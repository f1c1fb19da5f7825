// =============================================================================
// cpd_regs_bind.sv : checkers bound to the register file
// =============================================================================

bind cpd_regs cpd_apb_chk #(
    .ADDR_W  (cpd_pkg::APB_ADDR_W),
    .DATA_W  (32),
    .MAX_WAIT(rdwin.RDWIN_MAX_WAIT + 1)
) u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);

bind cpd_regs cpd_regs_chk #(
    .S0_MAX_WAIT(5)
) u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .irq             (irq),
    .dp_rst_n        (dp_rst_n),
    .enable          (ctrl_live.enable),
    .cfg             (cfg_bus.cfg),
    .seq_state       (cfg_bus.seq_state),
    .loops_open      (cfg_bus.loops_open),
    .loops_settled   (cfg_bus.loop_status.settled),
    .restart         (cfg_bus.restart),
    .release_open    (cfg_bus.release_open),
    .drain_open      (cfg_bus.drain_open),
    .irq_status      (irq_status_q),
    .irq_enable      (irq_enable_q),
    .s0_wait         (apb_state_q == APB_S0),
    .window_wait     (apb_state_q == APB_WINDOW),
    .arrive_req      (s0_arrive.req),
    .arrive_gnt      (s0_arrive.gnt),
    .arrive_addr     (s0_arrive.addr),
    .arrive_rsp_valid(s0_arrive.rsp_valid),
    .emit_req        (s0_emit.req),
    .emit_gnt        (s0_emit.gnt),
    .emit_addr       (s0_emit.addr),
    .emit_rsp_valid  (s0_emit.rsp_valid),
    .rdwin_req       (rdwin.req),
    .rdwin_rsp_valid (rdwin.rsp_valid)
);
