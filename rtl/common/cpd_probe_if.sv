// =============================================================================
// cpd_probe_if.sv : random bin reads of the finished FFT result
// =============================================================================

interface cpd_probe_if;
  import cpd_pkg::*;

  // Requests are accepted every clock while the result is held for probing.
  // Responses return in request order, PROBE_LATENCY clocks later.
  localparam int unsigned PROBE_LATENCY = 3;

  logic        req;
  bin_t        bin;
  logic        rsp_valid;
  fft_sample_t rsp_i;
  fft_sample_t rsp_q;

  modport acq(output req, output bin, input rsp_valid, input rsp_i, input rsp_q);
  modport fft(input req, input bin, output rsp_valid, output rsp_i, output rsp_q);

endinterface
