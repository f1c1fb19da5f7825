// =============================================================================
// cpd_est.sv : channel estimator, symbol timeline and core
// =============================================================================

module cpd_est
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          cpd_cfg_if.est   cfg_bus,
          cpd_cell_if.snk  cells,
          cpd_class_if.est arrive,
          cpd_class_if.est emit,
          cpd_est_if.src   out,
          cpd_cir_if.est   cir,
          cpd_dc_if.est    dc
);

  // ---------------------------------------------------------------------------
  // Symbol timeline
  // ---------------------------------------------------------------------------
  cpd_est2d_if held ();
  logic        hold_flush;
  logic [ 7:0] hold_flushed;
  logic        hold_two_d;

  cpd_est_hold u_hold (
      .clk         (clk),
      .rst_n       (rst_n),
      .est_2d      (cfg_bus.cfg.est_2d),
      .manual      (cfg_bus.cfg.manual),
      .window_start(cfg_bus.cfg.window_start),
      .kmin        (cfg_bus.cfg.kmin),
      .kmax        (cfg_bus.cfg.kmax),
      .notch       (cfg_bus.cfg.notch),
      .restart     (cfg_bus.restart),
      .released_seq(cfg_bus.released_seq),
      .released_any(cfg_bus.released_any),
      .cells       (cells),
      .arrive      (arrive),
      .emit        (emit),
      .out         (held),
      .flush_event (hold_flush),
      .flushed     (hold_flushed),
      .two_d_last  (hold_two_d)
  );

  // ---------------------------------------------------------------------------
  // Estimator core
  // ---------------------------------------------------------------------------
  // Data symbols arriving, for their hold terms. A first cell is counted when
  // it is presented, because in frequency-only mode the core takes it only
  // after the symbol has started.
  logic arrival;
  logic arrival_open;

  assign arrival = cells.valid && cells.first && !cells.desc.preamble && !arrival_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_open <= 1'b0;
    end else if (cells.valid && cells.ready && cells.first) begin
      arrival_open <= 1'b0;
    end else if (arrival) begin
      arrival_open <= 1'b1;
    end
  end

  cpd_est_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus),
      .held       (held),
      .flush_event(hold_flush),
      .flushed    (hold_flushed),
      .two_d_last (hold_two_d),
      .arrival    (arrival),
      .arrival_seq(cells.desc.seq),
      .out        (out),
      .cir        (cir),
      .dc         (dc)
  );

endmodule
