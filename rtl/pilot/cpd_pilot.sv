// =============================================================================
// cpd_pilot.sv : pilot reference generator
// =============================================================================

module cpd_pilot
  import cpd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          cpd_cfg_if.pilot  cfg_bus,
          cpd_class_if.gen  arrive,
          cpd_class_if.gen  emit,
          cpd_s0_if.reader  s0_arrive,
          cpd_s0_if.reader  s0_emit,
          cpd_cplist_if.gen cplist
);

  localparam int unsigned RK_BITS = SPAN_CELLS / PILOT_STEP + 1;
  localparam int unsigned S0_POS_W = 15;
  localparam int unsigned KL1_POS_W = 12;
  localparam int unsigned SP_POS_W = 7;
  localparam int unsigned STEP_POS_W = 3;

  logic                      table_ready;
  logic                      ready_pulse;
  logic     [   RK_BITS-1:0] rk;
  carrier_t                  span_origin;
  logic     [  S0_POS_W-1:0] origin_mod_s0;
  logic     [ KL1_POS_W-1:0] origin_mod_kl1;
  logic     [  SP_POS_W-1:0] origin_mod_96;
  logic     [STEP_POS_W-1:0] origin_mod_6;

  // ---------------------------------------------------------------------------
  // Reference table
  // ---------------------------------------------------------------------------
  cpd_pilot_ref u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .window_start  (cfg_bus.cfg.window_start),
      .kmin          (cfg_bus.cfg.kmin),
      .kmax          (cfg_bus.cfg.kmax),
      .notch         (cfg_bus.cfg.notch),
      .table_ready   (table_ready),
      .ready_pulse   (ready_pulse),
      .rk            (rk),
      .span_origin   (span_origin),
      .origin_mod_s0 (origin_mod_s0),
      .origin_mod_kl1(origin_mod_kl1),
      .origin_mod_96 (origin_mod_96),
      .origin_mod_6  (origin_mod_6),
      .cplist        (cplist)
  );

  // ---------------------------------------------------------------------------
  // Class streams
  // ---------------------------------------------------------------------------
  cpd_pilot_walk u_walk_arrive (
      .clk           (clk),
      .rst_n         (rst_n),
      .kmin          (cfg_bus.cfg.kmin),
      .kmax          (cfg_bus.cfg.kmax),
      .notch         (cfg_bus.cfg.notch),
      .table_ready   (table_ready),
      .rk            (rk),
      .span_origin   (span_origin),
      .origin_mod_s0 (origin_mod_s0),
      .origin_mod_kl1(origin_mod_kl1),
      .origin_mod_96 (origin_mod_96),
      .origin_mod_6  (origin_mod_6),
      .cls_bus       (arrive),
      .s0            (s0_arrive)
  );

  cpd_pilot_walk u_walk_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .kmin          (cfg_bus.cfg.kmin),
      .kmax          (cfg_bus.cfg.kmax),
      .notch         (cfg_bus.cfg.notch),
      .table_ready   (table_ready),
      .rk            (rk),
      .span_origin   (span_origin),
      .origin_mod_s0 (origin_mod_s0),
      .origin_mod_kl1(origin_mod_kl1),
      .origin_mod_96 (origin_mod_96),
      .origin_mod_6  (origin_mod_6),
      .cls_bus       (emit),
      .s0            (s0_emit)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg_bus.pilot_status.ready          = table_ready;
    cfg_bus.pilot_events                = '0;
    cfg_bus.pilot_events[EV_PILOTS_RDY] = ready_pulse;
  end

endmodule
