// =============================================================================
// cpd_cir_if.sv : pilot grid into the CIR slot and impulse response out
// =============================================================================

interface cpd_cir_if;
  import cpd_pkg::*;

  // Estimator to FFT: 1024 grid values of one symbol
  logic                    grid_valid;
  logic                    grid_ready;
  fft_sample_t             grid_i;
  fft_sample_t             grid_q;
  logic                    grid_last;

  // FFT to measurement: 1024 CIR bins
  logic                    cir_valid;
  logic                    cir_ready;
  fft_sample_t             cir_i;
  fft_sample_t             cir_q;
  logic        [      9:0] cir_bin;
  logic                    cir_last;
  logic        [EXP_W-1:0] cir_exponent;
  logic                    cir_abort;

  modport est(output grid_valid, input grid_ready, output grid_i, output grid_q, output grid_last);
  modport fft(
      input grid_valid,
      output grid_ready,
      input grid_i,
      input grid_q,
      input grid_last,
      output cir_valid,
      input cir_ready,
      output cir_i,
      output cir_q,
      output cir_bin,
      output cir_last,
      output cir_exponent,
      output cir_abort
  );
  modport meas(
      input cir_valid,
      output cir_ready,
      input cir_i,
      input cir_q,
      input cir_bin,
      input cir_last,
      input cir_exponent,
      input cir_abort
  );

endinterface
