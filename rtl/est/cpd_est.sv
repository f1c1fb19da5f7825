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
  cpd_est2d_if timeline ();
  cpd_est2d_if held ();
  logic       hold_flush;
  logic [7:0] hold_flushed;
  logic       hold_two_d;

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
      .out         (timeline),
      .flush_event (hold_flush),
      .flushed     (hold_flushed),
      .two_d_last  (hold_two_d)
  );

  // ---------------------------------------------------------------------------
  // Register stage between timeline and core
  // ---------------------------------------------------------------------------
  // The core's ready is formed late from the stall of the front end's pipeline.
  // The stage gives the timeline, and through it the FFT drain and the class
  // streams, a ready from a register.
  typedef struct packed {
    fft_sample_t i;
    fft_sample_t q;
    span_t       span;
    logic        first;
    logic        last;
    sym_desc_t   desc;
    cell_class_e cls;
    logic        sign;
    logic        two_d;
    logic        flushed;
    logic        pilot_valid;
    est_sample_t pilot_i;
    est_sample_t pilot_q;
  } core_cell_t;

  core_cell_t timeline_cell;
  core_cell_t core_cell;

  assign timeline_cell = '{
          i: timeline.i,
          q: timeline.q,
          span: timeline.span,
          first: timeline.first,
          last: timeline.last,
          desc: timeline.desc,
          cls: timeline.cls,
          sign: timeline.sign,
          two_d: timeline.two_d,
          flushed: timeline.flushed,
          pilot_valid: timeline.pilot_valid,
          pilot_i: timeline.pilot_i,
          pilot_q: timeline.pilot_q
      };

  cpd_est_skid #(
      .WIDTH($bits(core_cell_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (timeline.valid),
      .in_ready (timeline.ready),
      .in_data  (timeline_cell),
      .out_valid(held.valid),
      .out_ready(held.ready),
      .out_data (core_cell)
  );

  assign held.i           = core_cell.i;
  assign held.q           = core_cell.q;
  assign held.span        = core_cell.span;
  assign held.first       = core_cell.first;
  assign held.last        = core_cell.last;
  assign held.desc        = core_cell.desc;
  assign held.cls         = core_cell.cls;
  assign held.sign        = core_cell.sign;
  assign held.two_d       = core_cell.two_d;
  assign held.flushed     = core_cell.flushed;
  assign held.pilot_valid = core_cell.pilot_valid;
  assign held.pilot_i     = core_cell.pilot_i;
  assign held.pilot_q     = core_cell.pilot_q;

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
