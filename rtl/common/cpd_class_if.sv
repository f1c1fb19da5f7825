// =============================================================================
// cpd_class_if.sv : per-carrier cell class stream from the pilot generator
// =============================================================================

interface cpd_class_if;
  import cpd_pkg::*;

  // Symbol request, accepted with req_ready
  logic              req_valid;
  logic              req_ready;
  logic        [1:0] req_lmod;  // l mod Dy of the symbol
  logic              req_gi128;
  logic              req_rc_enable;  // reserved-cell enable from the descriptor

  // Class stream, SPAN_CELLS entries per request in span order
  logic              valid;
  logic              ready;
  cell_class_e       cls;
  logic              sign;  // pilot reference r_k, 1 means -7/3
  span_t             span;
  logic              last;

  modport gen(
      input req_valid,
      output req_ready,
      input req_lmod,
      input req_gi128,
      input req_rc_enable,
      output valid,
      input ready,
      output cls,
      output sign,
      output span,
      output last
  );
  modport est(
      output req_valid,
      input req_ready,
      output req_lmod,
      output req_gi128,
      output req_rc_enable,
      input valid,
      output ready,
      input cls,
      input sign,
      input span,
      input last
  );

endinterface
