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
    input logic                ratio_valid,
    input lock_status_t        lock_status
);

  // Once locked, every symbol that the frequency detector judges must stay
  // within the bound
  a_locked_phase_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    !manual && seq_state == SEQ_LOCKED && judge && phase_judged
    |-> error_magnitude <= 17'(lock_threshold))
  else $error("cpd_lock_chk: phase error %0d above the bound in LOCKED", error_magnitude);

  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart |=> !lock_status.timing_lock && !lock_status.freq_lock && !lock_status.frame_lock)
  else $error("cpd_lock_chk: lock flag kept through a restart");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sym_valid, ratio_valid}))
  else $error("cpd_lock_chk: report strobe unknown");

endmodule
