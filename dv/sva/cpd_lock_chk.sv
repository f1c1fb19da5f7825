// =============================================================================
// cpd_lock_chk.sv : lock detector assertions
// =============================================================================

module cpd_lock_chk
  import cpd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                manual,
    input seq_state_e          seq_state,
    input logic                restart,
    input logic                judge,
    input logic                phase_judged,
    input logic         [16:0] error_magnitude,
    input logic         [15:0] lock_threshold,
    input logic                sym_valid,
    input logic                sym_preamble,
    input logic         [ 3:0] loss_count,
    input logic                ratio_valid,
    input lock_status_t        lock_status
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Once locked, every symbol that the frequency detector judges must stay
  // within the bound. A gap or a jump of the signal is exempt from the input
  // sample where it starts to the restart that it causes.
  int unsigned breaks_seen;
  bit          break_exempt;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      breaks_seen  <= cpd_dv_pkg::signal_breaks;
      break_exempt <= 1'b0;
    end else if (cpd_dv_pkg::signal_breaks != breaks_seen) begin
      breaks_seen  <= cpd_dv_pkg::signal_breaks;
      break_exempt <= 1'b1;
    end
  end

  always_comb cpd_dv_pkg::phase_bound_exempt = break_exempt;

  a_locked_phase_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !break_exempt && !manual && seq_state == SEQ_LOCKED && judge && phase_judged
    |-> error_magnitude <= 17'(lock_threshold))
  else $error("cpd_lock_chk: phase error %0d above the bound in LOCKED", error_magnitude);

  // Preamble reports in a row, counted here apart from the design
  localparam int unsigned RUN_LIMIT = 16;
  localparam int unsigned STATUS_DELAY = 5;

  int unsigned preambles_in_row;
  int unsigned loss_need;

  assign loss_need = (loss_count == '0) ? 1 : int'(loss_count);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      preambles_in_row <= 0;
    end else if (sym_valid) begin
      preambles_in_row <= sym_preamble ? preambles_in_row + 1 : 0;
    end
  end

  a_preamble_run_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || restart)
    sym_valid && sym_preamble && (preambles_in_row + 1 >= RUN_LIMIT + loss_need)
    |-> ##STATUS_DELAY !lock_status.frame_lock)
  else $error("cpd_lock_chk: frame lock kept after %0d preambles in a row", preambles_in_row + 1);

  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    restart |=> !lock_status.timing_lock && !lock_status.freq_lock && !lock_status.frame_lock)
  else $error("cpd_lock_chk: lock flag kept through a restart");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown({sym_valid, ratio_valid}))
  else $error("cpd_lock_chk: report strobe unknown");

endmodule
