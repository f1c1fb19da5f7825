// =============================================================================
// cpd_seq.sv : acquisition sequencer
// =============================================================================

module cpd_seq
  import cpd_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       run_next,
    input  logic       manual,
    output seq_state_e seq_state,
    output logic       loops_open
);

  seq_state_e state_q;
  seq_state_e state_d;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // The state follows the datapath reset of the next cycle, so LOCKED or AGC is
  // shown from the first cycle in which the units run.
  always_comb begin
    state_d = state_q;
    if (!run_next) begin
      state_d = SEQ_IDLE;
    end else if (state_q == SEQ_IDLE) begin
      state_d = manual ? SEQ_LOCKED : SEQ_AGC;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign seq_state = state_q;

  // ---------------------------------------------------------------------------
  // Loop control
  // ---------------------------------------------------------------------------

  // Manual mode holds every loop open at its register value. In automatic mode
  // the loops close from pull-in on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loops_open <= 1'b1;
    end else begin
      loops_open <= manual || !(state_d inside {SEQ_PULLIN, SEQ_FILL, SEQ_LOCKED});
    end
  end

endmodule
