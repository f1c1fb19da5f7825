// =============================================================================
// cpd_est_screen_chk.sv : segment-end screen sequencing
// =============================================================================

module cpd_est_screen_chk
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          symbol_start,
    input logic                          start,
    input logic                          busy,
    input logic                          done,
    input logic                          right,
    input logic     [SCREEN_COUNT_W-1:0] held,
    input complex_t [   SCREEN_HOLD-1:0] pilots,
    input logic                          edge_valid,
    input logic     [SCREEN_PHASE_W-1:0] edge_phase,
    input complex_t                      edge_value
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Between a start and its done the writer takes no event
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (done) begin
      running <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      start |-> !running && !busy)
  else $error("cpd_est_screen_chk: screen started while running");

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      done |-> running && !busy)
  else $error("cpd_est_screen_chk: done without a running screen");

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      start |-> ##[1:40] done)
  else $error("cpd_est_screen_chk: screen did not finish within 40 clocks");

  // ---------------------------------------------------------------------------
  // Inputs held while running
  // ---------------------------------------------------------------------------
  a_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      running && !start |-> $stable(
      right
  ) && $stable(
      held
  ) && $stable(
      pilots
  ) && $stable(
      edge_valid
  ) && $stable(
      edge_phase
  ) && $stable(
      edge_value
  ))
  else $error("cpd_est_screen_chk: screen inputs changed while running");

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      start |-> held <= SCREEN_COUNT_W'(SCREEN_HOLD))
  else $error("cpd_est_screen_chk: %0d pilots held", held);

endmodule
