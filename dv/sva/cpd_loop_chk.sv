// =============================================================================
// cpd_loop_chk.sv : pilot stream, CPE and loop assertions
// =============================================================================

module cpd_loop_chk
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cp_valid,
    input logic                     cp_first,
    input logic                     cp_last,
    input logic                     sum_valid,
    input logic                     atan_busy,
    input logic                     coarse_busy,
    input logic                     ramp_gain_late,
    input logic                     frame_load,
    input logic                     store_busy,
    input logic                     cpe_done,
    input phase_t                   cpe_angle,
    input logic                     cpe_valid,
    input phase_t                   cpe,
    input phase_t                   status_cpe,
    input logic                     manual,
    input logic                     apply_valid,
    input logic signed [ NCO_W-1:0] nco_word,
    input logic signed [STEP_W-1:0] step_corr,
    input logic                     slip_valid,
    input logic                     post_missed,
    input logic                     post_stopped,
    input logic                     phase_in_bound,
    input logic                     restart,
    input logic        [ IRQ_W-1:0] loop_events
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass tracking
  // ---------------------------------------------------------------------------
  logic               open;
  logic               busy;
  logic [COUNT_W-1:0] beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open  <= 1'b0;
      busy  <= 1'b0;
      beats <= '0;
    end else begin
      if (cp_valid && (cp_first || open)) begin
        open  <= !cp_last;
        beats <= cp_first ? COUNT_W'(1) : beats + 1'b1;
      end
      if (cp_valid && cp_last && (cp_first || open)) begin
        busy <= 1'b1;
      end else if (cpe_done) begin
        busy <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot stream
  // ---------------------------------------------------------------------------
  a_first_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cp_valid && cp_first |-> !open)
  else $error("cpd_loop_chk: a pass started before the previous one ended");

  a_beats_fit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cp_valid && open && !cp_first |-> beats < COUNT_W'(CP_SLOTS))
  else $error("cpd_loop_chk: more pilots in a pass than store slots");

  // The store is rewritten by a new pass, so passes must not overlap
  a_no_beat_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cp_valid |-> !busy)
  else $error("cpd_loop_chk: pilot beat while the previous CPE is in progress");

  a_atan_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sum_valid |-> !atan_busy)
  else $error("cpd_loop_chk: arctangent started while busy");

  // The held coarse sums are taken with the CPE
  a_coarse_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cpe_done |-> !coarse_busy)
  else $error("cpd_loop_chk: coarse sums not final when the CPE is done");

  // The manual gain comes from a divider that must end before the ramp scan
  a_ramp_gain_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !ramp_gain_late)
  else $error("cpd_loop_chk: coarse timing of a manual pass not ready for the ramp scan");

  // The frame pilots are copied from a store that holds one whole pass
  a_frame_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frame_load |-> !store_busy)
  else $error("cpd_loop_chk: frame pilots loaded while a pass is in the store");

  // ---------------------------------------------------------------------------
  // CPE output
  // ---------------------------------------------------------------------------
  a_cpe_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cp_valid && cp_last && (cp_first || open) |-> ##[1:CPE_LATENCY-1] cpe_done)
  else $error("cpd_loop_chk: CPE later than CPE_LATENCY");

  a_cpe_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cpe_done |=> cpe_valid && (cpe == $past(
      cpe_angle
  )) && (status_cpe == $past(
      cpe_angle
  )))
  else $error("cpd_loop_chk: CPE not presented after the arctangent");

  a_cpe_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cpe_valid && !(cp_valid && cp_first) && !cpe_done |=> cpe_valid && $stable(
      cpe
  ))
  else $error("cpd_loop_chk: CPE changed while held");

  a_cpe_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cp_valid && cp_first && !cpe_done |=> !cpe_valid)
  else $error("cpd_loop_chk: CPE still valid after a pass started");

  a_cpe_reset :
  assert property (@(posedge clk) !rst_n |=> !cpe_valid && (cpe == '0) && (status_cpe == '0))
  else $error("cpd_loop_chk: CPE not cleared by reset");

  // ---------------------------------------------------------------------------
  // Loops
  // ---------------------------------------------------------------------------
  a_manual_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    manual |-> !apply_valid && !slip_valid && (nco_word == '0) && (step_corr == '0))
  else $error("cpd_loop_chk: correction or slip in manual mode");

  // A decision may miss the next report only when the input stopped after
  // its own window, which leaves its own report as the last one
  a_post_found :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) post_missed |-> post_stopped)
  else $error("cpd_loop_chk: update without the boundary report of the next symbol");

  // A gap or a jump of the signal is exempt from the input sample where it
  // starts to the restart that it causes, as in the lock checker. Unit tests
  // that drive the loop past its range turn the bound off with +no_phase_bound.
  bit          phase_bound_on;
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

  initial phase_bound_on = !$test$plusargs("no_phase_bound");

  a_phase_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    phase_bound_on && !break_exempt |-> phase_in_bound)
  else $error("cpd_loop_chk: phase error above twice the lock threshold while locked");

  a_no_events :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) loop_events == '0)
  else $error("cpd_loop_chk: loop event raised");

endmodule
