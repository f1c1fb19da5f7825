// =============================================================================
// cpd_eqc_if.sv : equalized cells with weights into the formatter
// =============================================================================

interface cpd_eqc_if;
  import cpd_pkg::*;

  logic                       valid;
  logic                       ready;
  out_sample_t                i;
  out_sample_t                q;
  logic        [WEIGHT_W-1:0] weight;
  logic                       erased;
  cell_class_e                cls;
  span_t                      span;
  logic                       first;
  logic                       last;
  sym_desc_t                  desc;

  modport src(
      output valid,
      output i,
      output q,
      output weight,
      output erased,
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
      input weight,
      input erased,
      input cls,
      input span,
      input first,
      input last,
      input desc,
      output ready
  );
  modport mon(
      input valid,
      input i,
      input q,
      input weight,
      input erased,
      input cls,
      input span,
      input first,
      input last,
      input desc,
      input ready
  );

endinterface
