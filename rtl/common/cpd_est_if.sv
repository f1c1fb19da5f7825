// =============================================================================
// cpd_est_if.sv : cells with their channel estimate into the equalizer
// =============================================================================

interface cpd_est_if;
  import cpd_pkg::*;

  logic                         valid;
  logic                         ready;
  fft_sample_t                  i;  // derotated cell
  fft_sample_t                  q;
  est_sample_t                  h_i;  // channel estimate, same scale as the cell
  est_sample_t                  h_q;
  logic        [    NVAR_W-1:0] nvar;  // noise variance of the carrier's group
  logic        [NVAR_EXP_W-1:0] nvar_exp;  // noise variance exponent, value nvar * 2^nvar_exp
  cell_class_e                  cls;
  span_t                        span;
  logic                         first;
  logic                         last;
  sym_desc_t                    desc;

  modport src(
      output valid,
      output i,
      output q,
      output h_i,
      output h_q,
      output nvar,
      output nvar_exp,
      output cls,
      output span,
      output first,
      output last,
      output desc,
      input ready
  );
  modport snk(
      input valid,
      input i,
      input q,
      input h_i,
      input h_q,
      input nvar,
      input nvar_exp,
      input cls,
      input span,
      input first,
      input last,
      input desc,
      output ready
  );

endinterface
