// =============================================================================
// cpd_release_if.sv : transform-done notice and symbol release
// =============================================================================

interface cpd_release_if;
  import cpd_pkg::*;

  // FFT to acquisition: a finished result waits for its probe pass
  logic                     done;
  timing_desc_t             done_desc;
  logic         [EXP_W-1:0] done_exponent;

  // Acquisition to FFT: the result is released to the drain
  logic                     valid;
  logic                     ready;
  sym_desc_t                desc;
  logic                     drop;  // with valid: free the result without draining it
  logic                     stale;  // with valid: framed before the last restart, always dropped

  modport acq(
      input done,
      input done_desc,
      input done_exponent,
      output valid,
      output desc,
      output drop,
      output stale,
      input ready
  );
  modport fft(
      output done,
      output done_desc,
      output done_exponent,
      input valid,
      input desc,
      input drop,
      output ready
  );

endinterface
