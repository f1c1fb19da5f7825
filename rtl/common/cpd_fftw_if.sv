// =============================================================================
// cpd_fftw_if.sv : framed useful-part samples into the FFT
// =============================================================================

interface cpd_fftw_if;
  import cpd_pkg::*;

  logic         valid;
  elem_sample_t i;
  elem_sample_t q;
  bin_t         index;  // 0 to FFT_N-1 within the useful part
  logic         start;  // with index 0
  timing_desc_t desc;  // valid with start

  modport framer(output valid, output i, output q, output index, output start, output desc);
  modport fft(input valid, input i, input q, input index, input start, input desc);

endinterface
