// =============================================================================
// cpd_loop_if.sv : loop corrections to the front end and framer
// =============================================================================

interface cpd_loop_if;
  import cpd_pkg::*;

  // Corrections are registered and applied at the next symbol boundary
  logic signed [ NCO_W-1:0] nco_word;
  logic signed [STEP_W-1:0] step_corr;
  logic                     slip_valid;
  logic                     slip_late;  // window moves one sample later
  logic                     cpe_valid;
  phase_t                   cpe;
  logic                     boundary;  // first sample of a symbol's guard

  modport loop(
      output nco_word,
      output step_corr,
      output slip_valid,
      output slip_late,
      output cpe_valid,
      output cpe,
      input boundary
  );
  modport fe(input nco_word, input step_corr, input boundary);
  modport framer(input slip_valid, input slip_late, output boundary);
  modport acq(input cpe_valid, input cpe);

endinterface
