// =============================================================================
// cpd_fe_chk.sv : front-end strobe spacing and schedule assertions
// =============================================================================

module cpd_fe_chk
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Strobes along the chain
    input logic in_valid,
    input logic rate_valid,
    input logic rate_drop,
    input logic iq_valid,
    input logic trig_valid,
    input logic mix_valid,
    input logic interp_valid,
    input logic out_valid,

    // Resampler schedule
    input logic              fire,
    input logic              fire_q,
    input logic              branch_run,
    input logic [       1:0] branch,
    input logic [STEP_W-1:0] step,

    // Posted corrections and restart requests
    input logic                      post_new,
    input logic                      post_late,
    input logic                      post_pending,
    input logic                      post_armed,
    input elem_index_t               post_index,
    input elem_index_t               post_age,
    input logic         [STEP_W-1:0] post_step,
    input logic         [STEP_W-1:0] post_advance,
    input logic                      restart_new,
    input logic                      restart_late,
    input elem_index_t               restart_age,
    input elem_index_t               out_count,
    input logic                      word_load,
    input logic                      restart_load,
    input input_index_t              word_load_index,
    input input_index_t              restart_load_index,
    input input_index_t              accept_count,

    // AGC loop stages
    input logic agc_level_valid,
    input logic [2:0] agc_share_uses,
    input logic [1:0] iq_share_uses,
    input logic [1:0] mix_share_uses,
    input logic agc_step_valid,
    input logic agc_manual,
    input logic agc_first_block,
    input logic agc_gear_fast,
    input logic agc_geared,
    input logic dc_update_last,
    input logic dc_hold_valid,

    // Status and events
    input logic                     agc_override,
    input logic        [GAIN_W-1:0] agc_gain,
    input logic signed [  IQ_W-1:0] iq_gain,
    input logic        [ IRQ_W-1:0] events
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [IRQ_W-1:0] FE_EVENTS = (IRQ_W'(1) << EV_INPUT_RATE) | (IRQ_W'(1) << EV_CLIP);

  // ---------------------------------------------------------------------------
  // Spacing, at most one sample in any four clocks
  // ---------------------------------------------------------------------------
  a_rate_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rate_valid |=> !rate_valid [* 3])
  else $error("cpd_fe_chk: accepted samples closer than 4 clocks");

  a_mix_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mix_valid |=> !mix_valid [* 3])
  else $error("cpd_fe_chk: mixer outputs closer than 4 clocks");

  a_interp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) interp_valid |=> !interp_valid [* 3])
  else $error("cpd_fe_chk: interpolated samples closer than 4 clocks");

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |=> !out_valid [* 3])
  else $error("cpd_fe_chk: output strobes closer than 4 clocks");

  // The IQ and AGC multipliers serve one step per clock
  a_iq_share :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(iq_share_uses))
  else $error("cpd_fe_chk: IQ correction and estimation products in one clock");

  a_mix_share :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(mix_share_uses))
  else $error("cpd_fe_chk: in-phase and quadrature mixer products in one clock");

  a_agc_share :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(agc_share_uses))
  else $error("cpd_fe_chk: AGC gain, square and step products in one clock");

  // Every DC update lands with the hold decision of its own sample, in the
  // clock before the next sample can be accepted
  a_dc_hold_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dc_update_last |-> dc_hold_valid)
  else $error("cpd_fe_chk: DC update without its hold decision");

  a_dc_hold_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rate_valid |-> ##3 dc_hold_valid)
  else $error("cpd_fe_chk: DC hold decision not three clocks after the sample");

  // ---------------------------------------------------------------------------
  // Rate check
  // ---------------------------------------------------------------------------
  a_drop_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rate_drop |-> $past(in_valid))
  else $error("cpd_fe_chk: rate event without a strobe");

  a_drop_or_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |=> rate_valid != rate_drop)
  else $error("cpd_fe_chk: strobe neither accepted nor dropped");

  a_drop_close :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rate_valid ##1 in_valid |=> rate_drop)
  else $error("cpd_fe_chk: strobe one clock after an accepted one not dropped");

  // ---------------------------------------------------------------------------
  // Pipeline alignment
  // ---------------------------------------------------------------------------
  a_trig_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) trig_valid == iq_valid)
  else $error("cpd_fe_chk: NCO sine and cosine not aligned with the corrected sample");

  a_fire_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fire |-> mix_valid)
  else $error("cpd_fe_chk: resampler fired without an input sample");

  // The four branch clocks of one output end before the next output starts
  a_branch_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fire_q |-> !branch_run || branch == 2'd3)
  else $error("cpd_fe_chk: branch filters still busy at the next output");

  a_branch_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fire_q |=> branch_run && branch == 2'd0 ##1 branch == 2'd1 ##1 branch == 2'd2
               ##1 branch == 2'd3)
  else $error("cpd_fe_chk: branch filters out of order");

  // The gain of a sample must include the update of the one before
  a_agc_update_in_place :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    interp_valid |-> !agc_level_valid && !out_valid && !agc_step_valid)
  else $error("cpd_fe_chk: AGC sample arrived before the previous loop update");

  // Manual mode decides on the first block before any gear runs
  a_agc_manual_first_block :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    agc_manual && agc_first_block |-> !agc_gear_fast)
  else $error("cpd_fe_chk: AGC gear in the first block of a manual run");

  a_agc_geared_manual :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) agc_geared |-> agc_manual)
  else $error("cpd_fe_chk: AGC gear flag outside manual mode");

  a_agc_geared_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) agc_geared |=> agc_geared)
  else $error("cpd_fe_chk: AGC gear flag cleared without a reset");

  a_out_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fire |-> ##9 interp_valid)
  else $error("cpd_fe_chk: interpolated sample missing 9 clocks after the fire");

  // ---------------------------------------------------------------------------
  // Registers and events
  // ---------------------------------------------------------------------------
  a_step_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step >= STEP_MIN)
  else $error("cpd_fe_chk: step below one input sample");

  a_gain_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !agc_override |-> agc_gain != '0)
  else $error("cpd_fe_chk: AGC gain reached zero");

  a_iq_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(iq_gain))
  else $error("cpd_fe_chk: IQ gain unknown");

  // ---------------------------------------------------------------------------
  // Apply points
  // ---------------------------------------------------------------------------
  localparam elem_index_t HISTORY_REACH = elem_index_t'(16);

  a_post_reachable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    post_new |-> post_late || (post_age == '0) || post_age[ELEM_IDX_W-1])
  else $error("cpd_fe_chk: correction names an output formed too long ago");

  a_post_late_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) post_new && post_late |-> post_step == step)
  else $error("cpd_fe_chk: late correction changes the step");

  a_post_late_jump :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    post_new && post_late |-> post_advance == post_step)
  else $error("cpd_fe_chk: late correction carries a position step");

  a_post_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fire && post_pending && (out_count == post_index) |-> post_armed)
  else $error("cpd_fe_chk: correction arrived too close to its output");

  a_restart_reachable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    restart_new |-> restart_late || (restart_age == '0) || restart_age[ELEM_IDX_W-1])
  else $error("cpd_fe_chk: restart names an output formed too long ago");

  a_history_reach :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    post_new && post_late |-> post_age <= HISTORY_REACH)
  else $error("cpd_fe_chk: late correction beyond the base history");

  // The sample before J must still be ahead of the input side
  input_index_t word_ahead;
  input_index_t restart_ahead;

  assign word_ahead    = word_load_index - accept_count;
  assign restart_ahead = restart_load_index - accept_count;

  a_word_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) word_load |-> !word_ahead[INPUT_INDEX_W-1])
  else $error("cpd_fe_chk: word handed over after its input sample");

  a_restart_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    restart_load |-> !restart_ahead[INPUT_INDEX_W-1])
  else $error("cpd_fe_chk: restart handed over after its input sample");

  a_events_own :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (events & ~FE_EVENTS) == '0)
  else $error("cpd_fe_chk: event outside the front-end set");

endmodule
