// =============================================================================
// cpd_acq_chk.sv : probe pass and release assertions
// =============================================================================

module cpd_acq_chk
  import cpd_pkg::*;
#(
    parameter int unsigned LATENCY = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              idle,
    input logic              listing,
    input logic              combing,
    input logic              searching,
    input logic              search_done,
    input logic              search_decided,
    input logic signed [6:0] search_hypothesis,
    input logic              int_valid,
    input logic              restart,
    input logic              release_drop,
    input logic              release_stale,
    input logic              lock_valid,
    input logic              preamble,
    input logic              decide,
    input logic              correct,
    input logic              manual,
    input logic              agc_geared,
    input logic              comb_tag_valid,
    input logic              comb_tag_probed,
    input logic              done,
    input logic              release_valid,
    input logic              release_ready,
    input sym_desc_t         release_desc,
    input logic              probe_req,
    input logic              rsp_valid,
    input logic              list_start,
    input logic              list_valid,
    input logic              list_ready,
    input logic              list_last,
    input logic              list_empty,
    input logic              cp_valid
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
  // Release handshake
  // ---------------------------------------------------------------------------
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    release_valid && !release_ready |=> release_valid)
  else $error("cpd_acq_chk: release valid withdrawn before ready");

  a_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_valid && !release_ready |=> $stable(
      release_desc
  ))
  else $error("cpd_acq_chk: release descriptor changed while waiting");

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    release_valid && release_ready |=> !release_valid)
  else $error("cpd_acq_chk: second release without a transform");

  a_release_reset :
  assert property (@(posedge clk) !rst_n |=> !release_valid)
  else $error("cpd_acq_chk: release valid after reset");

  // The engine holds one result for probing, so a transform may only finish
  // once the previous result has been released.
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> idle)
  else $error("cpd_acq_chk: transform done during a probe pass");

  // ---------------------------------------------------------------------------
  // Probe port and CP list
  // ---------------------------------------------------------------------------
  a_probe_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) probe_req |-> listing || combing || searching)
  else $error("cpd_acq_chk: probe request outside the list, comb and search phases");

  // Clocks since reset, so requests cut by a reset are not expected back
  int unsigned run_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_clocks <= 0;
    end else if (run_clocks < LATENCY) begin
      run_clocks <= run_clocks + 1;
    end
  end

  a_probe_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (run_clocks == LATENCY) |-> (rsp_valid == $past(
      probe_req, LATENCY
  )))
  else $error("cpd_acq_chk: probe response out of step with its request");

  a_list_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) list_ready |-> listing)
  else $error("cpd_acq_chk: CP list taken outside the list phase");

  a_list_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) list_start |-> !list_valid)
  else $error("cpd_acq_chk: CP list offered before its start");

  a_list_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    list_valid && list_ready && list_last |=> !list_ready)
  else $error("cpd_acq_chk: CP list taken after its last entry");

  // The pass counts on a last entry among the probed ones
  a_list_empty_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) list_valid && list_empty |-> list_last)
  else $error("cpd_acq_chk: empty entry that does not close the list");

  a_cp_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cp_valid |-> !idle)
  else $error("cpd_acq_chk: CP beat outside a probe pass");

  a_cp_before_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_valid |-> !cp_valid)
  else $error("cpd_acq_chk: CP beat after the release");

  // ---------------------------------------------------------------------------
  // Comb check
  // ---------------------------------------------------------------------------
  a_comb_data_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) combing |-> !preamble)
  else $error("cpd_acq_chk: comb pass on a symbol voted a preamble");

  a_comb_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comb_tag_valid && comb_tag_probed |-> rsp_valid)
  else $error("cpd_acq_chk: comb probe response missing");

  a_correct_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    decide && correct |=> release_valid && release_desc.flush && !release_desc.preamble)
  else $error("cpd_acq_chk: corrected symbol released without a flush");

  // ---------------------------------------------------------------------------
  // Integer offset search and drop rule
  // ---------------------------------------------------------------------------
  a_search_automatic :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) searching |-> !manual && !int_valid)
  else $error("cpd_acq_chk: search in manual mode or after confirmation");

  a_search_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    search_done && search_decided |-> search_hypothesis >= -7'sd50 && search_hypothesis <= 7'sd50)
  else $error("cpd_acq_chk: decided hypothesis outside -50 to 50");

  a_int_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int_valid && !restart |=> int_valid)
  else $error("cpd_acq_chk: integer offset withdrawn without a restart");

  // Manual mode drops only symbols 0 and 1, and only after the AGC gears started
  a_manual_drop_early :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    release_valid && manual && release_drop |-> agc_geared && (release_desc.seq[SEQ_W-1:1] == '0))
  else $error("cpd_acq_chk: manual symbol dropped outside the AGC gears");

  // The restart flush of the estimator relies on every release before the
  // restart having completed its handshake
  a_restart_no_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    restart |-> !(release_valid && !release_drop))
  else $error("cpd_acq_chk: restart while a symbol waits for its release");

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_valid && release_stale |-> release_drop)
  else $error("cpd_acq_chk: symbol of the old run released");

  a_stale_no_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    release_valid && release_ready && release_stale |=> !lock_valid)
  else $error("cpd_acq_chk: lock report for a symbol of the old run");

  a_drain_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    release_valid && release_ready && !release_drop |=> lock_valid)
  else $error("cpd_acq_chk: drained symbol without a lock report");

  a_manual_no_correct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) manual |-> !correct)
  else $error("cpd_acq_chk: l corrected in manual mode");

endmodule
