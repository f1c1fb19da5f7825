// =============================================================================
// cpd_ts_chk.sv : time synchronizer assertions
// =============================================================================

module cpd_ts_chk
  import cpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sample_valid,
    input logic fftw_valid,
    input logic fftw_start,
    input bin_t fftw_index,
    input logic boundary,
    input logic bnd_framed,
    input elem_index_t bnd_index,
    input elem_index_t bnd_next,
    input logic bnd_gi128,
    input logic guard_found,
    input logic guard_event,
    input logic ratio_done_64,
    input logic ratio_done_128,
    input logic ratio_start_64,
    input logic ratio_start_128,
    input logic ratio_busy_64,
    input logic ratio_busy_128,
    input logic delay_read,
    input logic delay_write,
    input woff_t woff,
    input logic tail,
    input logic event_gi128,
    input logic [TIMING_W-1:0] phase_64,
    input logic [TIMING_W-1:0] phase_128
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
  // Input rate
  // ---------------------------------------------------------------------------

  // The delay line and the sum sequence need three clocks between strobes
  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sample_valid |=> !sample_valid [* 3])
  else $error("cpd_ts_chk: elementary strobes closer than 4 clocks");

  a_delay_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(delay_read && delay_write))
  else $error("cpd_ts_chk: delay line read and written in one clock");

  // ---------------------------------------------------------------------------
  // FFT write
  // ---------------------------------------------------------------------------
  a_start_index :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fftw_start |-> fftw_valid && (fftw_index == '0))
  else $error("cpd_ts_chk: start without index 0");

  a_start_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fftw_valid && (fftw_index == '0) |-> fftw_start)
  else $error("cpd_ts_chk: index 0 without start");

  // Indices of one symbol follow each other with nothing left out
  bin_t last_index;
  logic last_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen <= 1'b0;
    end else if (fftw_valid) begin
      last_seen  <= (fftw_index != bin_t'(FFT_N - 1));
      last_index <= fftw_index;
    end
  end

  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fftw_valid && last_seen |-> (fftw_index == last_index + 1'b1))
  else $error("cpd_ts_chk: useful-part index skipped");

  a_index_restart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fftw_valid && !last_seen |-> fftw_start)
  else $error("cpd_ts_chk: symbol framed from a nonzero index");

  // Held back-off samples may still be written when the next boundary comes
  a_boundary_guard :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(boundary && fftw_valid && !$past(tail)))
  else $error("cpd_ts_chk: boundary on a useful sample");

  a_boundary_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) boundary |=> !boundary)
  else $error("cpd_ts_chk: boundary longer than one clock");

  // A framed symbol lasts Ns samples, up to eight more or fewer at a slip
  elem_index_t report_length;
  elem_index_t report_nominal;

  assign report_length = bnd_next - bnd_index;
  assign report_nominal = elem_index_t'(FFT_N) + (bnd_gi128 ? elem_index_t'(NG_1_128)
                                                            : elem_index_t'(NG_1_64));

  a_report_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    boundary && bnd_framed |-> (report_length <= report_nominal + elem_index_t'(8))
                            && (report_length >= report_nominal - elem_index_t'(8)))
  else $error("cpd_ts_chk: boundary report with a symbol length other than Ns");

  // A restart clears the offset without a strobe, and the disable covers only
  // the clock of the restart itself.
  a_woff_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !$stable(woff) |-> $past(sample_valid) || $past(!rst_n))
  else $error("cpd_ts_chk: window offset moved between samples");

  // ---------------------------------------------------------------------------
  // Guard decision
  // ---------------------------------------------------------------------------
  a_found_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) guard_found |=> guard_found)
  else $error("cpd_ts_chk: guard lost without a reset");

  a_event_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) guard_event |-> guard_found)
  else $error("cpd_ts_chk: guard event without a found guard");

  // The event must reach the framer before the earliest start sample
  a_event_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    guard_event |-> (event_gi128 ? (phase_128 < TIMING_W'(NG_1_128 / 2))
                                 : (phase_64 < TIMING_W'(NG_1_64 / 2))))
  else $error("cpd_ts_chk: guard event after the earliest framing start");

  a_ratio_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(ratio_done_64 && ratio_done_128))
  else $error("cpd_ts_chk: both ratio results in one clock");

  a_ratio_free_64 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(ratio_start_64 && ratio_busy_64))
  else $error("cpd_ts_chk: Ng 64 divider started while busy");

  a_ratio_free_128 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(ratio_start_128 && ratio_busy_128))
  else $error("cpd_ts_chk: Ng 32 divider started while busy");

endmodule
