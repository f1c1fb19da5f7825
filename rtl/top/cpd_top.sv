// =============================================================================
// cpd_top.sv : Coping-Demod DVB-C2 inner receiver top level
// =============================================================================

module cpd_top
  import cpd_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    input  logic                  in_valid,
    input  logic [      IN_W-1:0] in_i,
    input  logic [      IN_W-1:0] in_q,
    input  logic [ INST_ID_W-1:0] inst_id,
    output logic                  irq,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [          31:0] m_axis_tdata,
    output logic [          47:0] m_axis_tuser,
    output logic                  m_axis_tlast
);

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  logic dp_rst_n;

  cpd_cfg_if cfg_bus ();
  cpd_s0_if s0_arrive ();
  cpd_s0_if s0_emit ();
  cpd_rdwin_if rdwin ();
  cpd_sample_if #(.WIDTH(IN_W)) tuner ();
  cpd_sample_if #(.WIDTH(ELEM_W)) elementary ();
  cpd_loop_if loop ();
  cpd_dc_if dc ();
  cpd_fftw_if fftw ();
  cpd_probe_if probe ();
  cpd_release_if release_bus ();
  cpd_cplist_if cplist ();
  cpd_cp_if cp ();
  cpd_cell_if drained ();
  cpd_class_if class_arrive ();
  cpd_class_if class_emit ();
  cpd_est_if estimated ();
  cpd_eqc_if equalized ();
  cpd_cir_if cir ();

  assign tuner.valid         = in_valid;
  assign tuner.i             = in_i;
  assign tuner.q             = in_q;

  // ---------------------------------------------------------------------------
  // 1 Registers and sequencer
  // ---------------------------------------------------------------------------
  cpd_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .inst_id   (inst_id),
      .irq       (irq),
      .dp_rst_n  (dp_rst_n),
      .elem_valid(elementary.valid),
      .boundary  (loop.boundary && loop.bnd_framed),
      .cfg_bus   (cfg_bus.regs),
      .s0_arrive (s0_arrive.regs),
      .s0_emit   (s0_emit.regs),
      .rdwin     (rdwin.regs)
  );

  // ---------------------------------------------------------------------------
  // 2 Front end
  // ---------------------------------------------------------------------------
  cpd_fe u_fe (
      .clk    (clk),
      .rst_n  (dp_rst_n),
      .cfg_bus(cfg_bus.fe),
      .in     (tuner.snk),
      .out    (elementary.src),
      .loop   (loop.fe),
      .dc     (dc.fe)
  );

  // ---------------------------------------------------------------------------
  // 3 Time synchronizer
  // ---------------------------------------------------------------------------
  cpd_ts u_ts (
      .clk    (clk),
      .rst_n  (dp_rst_n),
      .cfg_bus(cfg_bus.ts),
      .in     (elementary.snk),
      .fftw   (fftw.framer),
      .loop   (loop.framer)
  );

  // ---------------------------------------------------------------------------
  // 4 FFT engine
  // ---------------------------------------------------------------------------
  cpd_fft u_fft (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .cfg_bus    (cfg_bus.fft),
      .fftw       (fftw.fft),
      .probe      (probe.fft),
      .release_bus(release_bus.fft),
      .cells      (drained.src),
      .cir        (cir.fft)
  );

  // ---------------------------------------------------------------------------
  // 5 Pilot reference generator
  // ---------------------------------------------------------------------------
  cpd_pilot u_pilot (
      .clk      (clk),
      .rst_n    (dp_rst_n),
      .cfg_bus  (cfg_bus.pilot),
      .arrive   (class_arrive.gen),
      .emit     (class_emit.gen),
      .s0_arrive(s0_arrive.reader),
      .s0_emit  (s0_emit.reader),
      .cplist   (cplist.gen)
  );

  // ---------------------------------------------------------------------------
  // 6 Probe pass and release
  // ---------------------------------------------------------------------------
  cpd_acq #(
      .CPE_WAIT(64)
  ) u_acq (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .cfg_bus    (cfg_bus.acq),
      .release_bus(release_bus.acq),
      .probe      (probe.acq),
      .cplist     (cplist.acq),
      .cp         (cp.acq),
      .loop       (loop.acq),
      .lock       (lock_bus.acq)
  );

  // ---------------------------------------------------------------------------
  // 7 Tracking loops
  // ---------------------------------------------------------------------------
  // A symbol of the old run is no decision of the restarted loops
  assign loop.rel_valid     = release_bus.valid && !release_bus.stale;
  assign loop.rel_seq       = release_bus.desc.seq;
  assign loop.rel_preamble  = release_bus.desc.preamble;
  assign loop.int_cfo       = cfg_bus.acq_status.int_cfo;
  assign loop.int_valid     = cfg_bus.acq_status.int_valid;
  assign loop.restart_req   = cfg_bus.restart;
  assign loop.restart_index = cfg_bus.restart_index;

  cpd_loop u_loop (
      .clk    (clk),
      .rst_n  (dp_rst_n),
      .cfg_bus(cfg_bus.loop),
      .cp     (cp.loop),
      .loop   (loop.loop),
      .dc     (dc.loop)
  );

  // ---------------------------------------------------------------------------
  // 8 Channel estimator
  // ---------------------------------------------------------------------------
  cpd_est u_est (
      .clk    (clk),
      .rst_n  (dp_rst_n),
      .cfg_bus(cfg_bus.est),
      .cells  (drained.snk),
      .arrive (class_arrive.est),
      .emit   (class_emit.est),
      .out    (estimated.src),
      .cir    (cir.est),
      .dc     (dc.est)
  );

  // ---------------------------------------------------------------------------
  // 9 Equalizer
  // ---------------------------------------------------------------------------
  cpd_eq u_eq (
      .clk  (clk),
      .rst_n(dp_rst_n),
      .in   (estimated.snk),
      .out  (equalized.src)
  );

  // ---------------------------------------------------------------------------
  // 10 Measurement
  // ---------------------------------------------------------------------------
  cpd_meas u_meas (
      .clk    (clk),
      .rst_n  (dp_rst_n),
      .cfg_bus(cfg_bus.meas),
      .cells  (equalized.mon),
      .cir    (cir.meas),
      .rdwin  (rdwin.meas)
  );

  // ---------------------------------------------------------------------------
  // 10 Measurement, lock detectors
  // ---------------------------------------------------------------------------
  cpd_lock_if lock_bus ();

  assign lock_bus.ratio_valid = loop.ratio_valid;
  assign lock_bus.ratio_seq   = loop.ratio_seq;
  assign lock_bus.ratio       = loop.ratio;

  cpd_meas_lock u_lock (
      .clk    (clk),
      .rst_n  (dp_rst_n),
      .cfg_bus(cfg_bus.lock),
      .lock   (lock_bus.lock)
  );

  // ---------------------------------------------------------------------------
  // 11 Cell formatter
  // ---------------------------------------------------------------------------
  cpd_fmt u_fmt (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .cfg_bus      (cfg_bus.fmt),
      .cells        (equalized.snk),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

endmodule
