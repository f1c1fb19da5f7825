// =============================================================================
// cpd_loop.sv : tracking loops, common phase error per symbol
// =============================================================================

module cpd_loop
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          cpd_cfg_if.loop  cfg_bus,
          cpd_cp_if.loop   cp,
          cpd_loop_if.loop loop
);

  // ---------------------------------------------------------------------------
  // Common phase error
  // ---------------------------------------------------------------------------
  logic   sum_valid;
  sum_t   sum_i;
  sum_t   sum_q;
  logic   cpe_done;
  phase_t cpe_angle;

  cpd_loop_cpe u_cpe (
      .clk      (clk),
      .rst_n    (rst_n),
      .cp_valid (cp.valid),
      .cp_first (cp.first),
      .cp_last  (cp.last),
      .cp_i     (cp.i),
      .cp_q     (cp.q),
      .cp_sign  (cp.sign),
      .sum_valid(sum_valid),
      .sum_i    (sum_i),
      .sum_q    (sum_q)
  );

  cpd_loop_atan u_atan (
      .clk  (clk),
      .rst_n(rst_n),
      .start(sum_valid),
      .x    (sum_i),
      .y    (sum_q),
      .done (cpe_done),
      .angle(cpe_angle)
  );

  // Hold the CPE until the next pass opens. The release samples it later
  // after a data symbol than after a preamble, so a pulse would be missed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop.cpe_valid <= 1'b0;
      loop.cpe       <= '0;
    end else if (cpe_done) begin
      loop.cpe_valid <= 1'b1;
      loop.cpe       <= cpe_angle;
    end else if (cp.valid && cp.first) begin
      loop.cpe_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier and clock loops
  // ---------------------------------------------------------------------------

  // Both loops are held open, so the front end and framer run from their
  // manual registers and no slip is requested.
  assign loop.nco_word   = '0;
  assign loop.step_corr  = '0;
  assign loop.slip_valid = 1'b0;
  assign loop.slip_late  = 1'b0;

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_bus.loop_status <= '0;
    end else if (cpe_done) begin
      cfg_bus.loop_status.cpe <= cpe_angle;
    end
  end

  assign cfg_bus.loop_events = '0;

endmodule
