// =============================================================================
// cpd_eq_flat.sv : equalizer with flat ports for equivalence
// =============================================================================

module cpd_eq_flat
  import cpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Estimated cells
    input  logic                     in_valid,
    output logic                     in_ready,
    input  fft_sample_t              in_i,
    input  fft_sample_t              in_q,
    input  est_sample_t              in_h_i,
    input  est_sample_t              in_h_q,
    input  logic        [NVAR_W-1:0] in_nvar,
    input  logic        [       4:0] in_nvar_exp,
    input  cell_class_e              in_cls,
    input  span_t                    in_span,
    input  logic                     in_first,
    input  logic                     in_last,
    input  sym_desc_t                in_desc,

    // Equalized cells
    output logic                       out_valid,
    input  logic                       out_ready,
    output out_sample_t                out_i,
    output out_sample_t                out_q,
    output logic        [WEIGHT_W-1:0] out_weight,
    output logic                       out_erased,
    output cell_class_e                out_cls,
    output span_t                      out_span,
    output logic                       out_first,
    output logic                       out_last,
    output sym_desc_t                  out_desc
);

  cpd_est_if est_bus ();
  cpd_eqc_if eqc_bus ();

  assign est_bus.valid    = in_valid;
  assign in_ready         = est_bus.ready;
  assign est_bus.i        = in_i;
  assign est_bus.q        = in_q;
  assign est_bus.h_i      = in_h_i;
  assign est_bus.h_q      = in_h_q;
  assign est_bus.nvar     = in_nvar;
  assign est_bus.nvar_exp = in_nvar_exp;
  assign est_bus.cls      = in_cls;
  assign est_bus.span     = in_span;
  assign est_bus.first    = in_first;
  assign est_bus.last     = in_last;
  assign est_bus.desc     = in_desc;

  assign out_valid        = eqc_bus.valid;
  assign eqc_bus.ready    = out_ready;
  assign out_i            = eqc_bus.i;
  assign out_q            = eqc_bus.q;
  assign out_weight       = eqc_bus.weight;
  assign out_erased       = eqc_bus.erased;
  assign out_cls          = eqc_bus.cls;
  assign out_span         = eqc_bus.span;
  assign out_first        = eqc_bus.first;
  assign out_last         = eqc_bus.last;
  assign out_desc         = eqc_bus.desc;

  cpd_eq u_eq (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (est_bus.snk),
      .out  (eqc_bus.src)
  );

endmodule
