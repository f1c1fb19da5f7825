// =============================================================================
// cpd_cell_if.sv : drained FFT cells in ascending span order
// =============================================================================

interface cpd_cell_if;
  import cpd_pkg::*;

  logic        valid;
  logic        ready;
  fft_sample_t i;
  fft_sample_t q;
  span_t       span;  // 0 to SPAN_CELLS-1
  logic        first;  // span 0, desc valid
  logic        last;  // span SPAN_CELLS-1
  sym_desc_t   desc;

  modport src(
      output valid,
      output i,
      output q,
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
      input span,
      input first,
      input last,
      input desc,
      output ready
  );

endinterface
