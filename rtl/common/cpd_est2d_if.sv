// =============================================================================
// cpd_est2d_if.sv : emitted symbol cells from the timeline to the core
// =============================================================================

interface cpd_est2d_if;
  import cpd_pkg::*;

  logic        valid;
  logic        ready;
  fft_sample_t i;  // drained cell, not derotated
  fft_sample_t q;
  span_t       span;
  logic        first;
  logic        last;
  sym_desc_t   desc;  // descriptor of the emitted symbol
  cell_class_e cls;  // emitted symbol's class, CLS_DATA for a preamble
  logic        sign;
  logic        two_d;  // grid of Dx carriers with pilot values, constant per symbol
  logic        flushed;  // emitted by a flush, constant per symbol
  logic        pilot_valid;  // live grid carrier of a two_d symbol
  est_sample_t pilot_i;  // time-interpolated least-squares pilot
  est_sample_t pilot_q;

  modport hold(
      output valid,
      output i,
      output q,
      output span,
      output first,
      output last,
      output desc,
      output cls,
      output sign,
      output two_d,
      output flushed,
      output pilot_valid,
      output pilot_i,
      output pilot_q,
      input ready
  );
  modport core(
      input valid,
      input i,
      input q,
      input span,
      input first,
      input last,
      input desc,
      input cls,
      input sign,
      input two_d,
      input flushed,
      input pilot_valid,
      input pilot_i,
      input pilot_q,
      output ready
  );

endinterface
