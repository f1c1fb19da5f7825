// =============================================================================
// cpd_cp_if.sv : continual-pilot stream of the probe pass
// =============================================================================

interface cpd_cp_if;
  import cpd_pkg::*;

  logic        valid;
  logic        first;
  logic        last;
  span_t       span;
  fft_sample_t i;
  fft_sample_t q;
  logic        sign;  // reference r_k, 1 means -7/3
  seq_t        seq;

  modport acq(
      output valid,
      output first,
      output last,
      output span,
      output i,
      output q,
      output sign,
      output seq
  );
  modport loop(
      input valid,
      input first,
      input last,
      input span,
      input i,
      input q,
      input sign,
      input seq
  );

endinterface
