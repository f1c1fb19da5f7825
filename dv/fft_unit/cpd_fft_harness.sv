// =============================================================================
// cpd_fft_harness.sv : flat-port shell of the FFT engine for lint
// =============================================================================

module cpd_fft_harness
  import cpd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     cfg,
    output fft_status_t              fft_status,
    output logic         [IRQ_W-1:0] fft_events,
    input  logic                     fftw_valid,
    input  elem_sample_t             fftw_i,
    input  elem_sample_t             fftw_q,
    input  bin_t                     fftw_index,
    input  logic                     fftw_start,
    input  timing_desc_t             fftw_desc,
    input  logic                     probe_req,
    input  bin_t                     probe_bin,
    output logic                     probe_rsp_valid,
    output fft_sample_t              probe_rsp_i,
    output fft_sample_t              probe_rsp_q,
    output logic                     done,
    output timing_desc_t             done_desc,
    output logic         [EXP_W-1:0] done_exponent,
    input  logic                     release_valid,
    output logic                     release_ready,
    input  sym_desc_t                release_desc,
    input  logic                     release_drop,
    output logic                     cells_valid,
    input  logic                     cells_ready,
    output fft_sample_t              cells_i,
    output fft_sample_t              cells_q,
    output span_t                    cells_span,
    output logic                     cells_first,
    output logic                     cells_last,
    output sym_desc_t                cells_desc,
    input  logic                     grid_valid,
    output logic                     grid_ready,
    input  fft_sample_t              grid_i,
    input  fft_sample_t              grid_q,
    input  logic                     grid_last,
    output logic                     cir_valid,
    input  logic                     cir_ready,
    output fft_sample_t              cir_i,
    output fft_sample_t              cir_q,
    output logic         [      9:0] cir_bin,
    output logic                     cir_last,
    output logic         [EXP_W-1:0] cir_exponent,
    output logic                     cir_abort
);

  cpd_cfg_if cfg_bus ();
  cpd_fftw_if fftw ();
  cpd_probe_if probe ();
  cpd_release_if release_bus ();
  cpd_cell_if cells ();
  cpd_cir_if cir ();

  assign cfg_bus.cfg       = cfg;
  assign fft_status        = cfg_bus.fft_status;
  assign fft_events        = cfg_bus.fft_events;
  assign fftw.valid        = fftw_valid;
  assign fftw.i            = fftw_i;
  assign fftw.q            = fftw_q;
  assign fftw.index        = fftw_index;
  assign fftw.start        = fftw_start;
  assign fftw.desc         = fftw_desc;
  assign probe.req         = probe_req;
  assign probe.bin         = probe_bin;
  assign probe_rsp_valid   = probe.rsp_valid;
  assign probe_rsp_i       = probe.rsp_i;
  assign probe_rsp_q       = probe.rsp_q;
  assign done              = release_bus.done;
  assign done_desc         = release_bus.done_desc;
  assign done_exponent     = release_bus.done_exponent;
  assign release_bus.valid = release_valid;
  assign release_ready     = release_bus.ready;
  assign release_bus.desc  = release_desc;
  assign release_bus.drop  = release_drop;
  assign cells_valid       = cells.valid;
  assign cells.ready       = cells_ready;
  assign cells_i           = cells.i;
  assign cells_q           = cells.q;
  assign cells_span        = cells.span;
  assign cells_first       = cells.first;
  assign cells_last        = cells.last;
  assign cells_desc        = cells.desc;
  assign cir.grid_valid    = grid_valid;
  assign grid_ready        = cir.grid_ready;
  assign cir.grid_i        = grid_i;
  assign cir.grid_q        = grid_q;
  assign cir.grid_last     = grid_last;
  assign cir_valid         = cir.cir_valid;
  assign cir.cir_ready     = cir_ready;
  assign cir_i             = cir.cir_i;
  assign cir_q             = cir.cir_q;
  assign cir_bin           = cir.cir_bin;
  assign cir_last          = cir.cir_last;
  assign cir_exponent      = cir.cir_exponent;
  assign cir_abort         = cir.cir_abort;

  cpd_fft u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus.fft),
      .fftw       (fftw.fft),
      .probe      (probe.fft),
      .release_bus(release_bus.fft),
      .cells      (cells.src),
      .cir        (cir.fft)
  );

endmodule
