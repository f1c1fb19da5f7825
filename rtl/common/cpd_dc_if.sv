// =============================================================================
// cpd_dc_if.sv : held pilot near 0 Hz and its DC reports
// =============================================================================

interface cpd_dc_if;
  import cpd_pkg::*;

  // Front end to estimator, carrier held near tuner 0 Hz
  logic                            held;
  carrier_t                        held_carrier;
  logic signed [DC_DISTANCE_W-1:0] held_distance;
  logic        [    DC_TURN_W-1:0] held_turn_64;
  logic        [    DC_TURN_W-1:0] held_turn_32;

  // Front end to estimator, hold terms of symbol term_seq, one pulse per framed boundary
  logic                            term_valid;
  seq_t                            term_seq;
  logic                            term_held;
  carrier_t                        term_carrier;
  logic signed [DC_DISTANCE_W-1:0] term_distance;
  logic        [    DC_TURN_W-1:0] term_turn_64;
  logic        [    DC_TURN_W-1:0] term_turn_32;
  logic        [    DC_ZONE_W-1:0] term_zone;  // data cells near 0 Hz erased

  // Estimator to front end, one pulse per replaced held pilot
  logic                            report_valid;
  seq_t                            report_seq;
  est_sample_t                     report_raw_i;
  est_sample_t                     report_raw_q;
  est_sample_t                     report_fill_i;
  est_sample_t                     report_fill_q;
  logic                            report_continual;  // the held pilot is a continual pilot
  logic signed [DC_DISTANCE_W-1:0] report_distance;
  logic        [    DC_TURN_W-1:0] report_turn;  // step of the symbol's guard

  modport fe(
      output held,
      output held_carrier,
      output held_distance,
      output held_turn_64,
      output held_turn_32,
      output term_valid,
      output term_seq,
      output term_held,
      output term_carrier,
      output term_distance,
      output term_turn_64,
      output term_turn_32,
      output term_zone,
      input report_valid,
      input report_seq,
      input report_raw_i,
      input report_raw_q,
      input report_fill_i,
      input report_fill_q,
      input report_continual,
      input report_distance,
      input report_turn
  );
  modport loop(input held, input held_carrier);
  modport est(
      input term_valid,
      input term_seq,
      input term_held,
      input term_carrier,
      input term_distance,
      input term_turn_64,
      input term_turn_32,
      input term_zone,
      output report_valid,
      output report_seq,
      output report_raw_i,
      output report_raw_q,
      output report_fill_i,
      output report_fill_q,
      output report_continual,
      output report_distance,
      output report_turn
  );

endinterface
