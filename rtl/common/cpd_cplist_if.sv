// =============================================================================
// cpd_cplist_if.sv : continual-pilot list of the window for the probe pass
// =============================================================================

interface cpd_cplist_if;
  import cpd_pkg::*;

  // One pass per start, in ascending span order, up to NUM_CP+2 entries
  logic  start;
  logic  valid;
  logic  ready;
  span_t span;
  logic  sign;  // reference r_k, 1 means -7/3
  logic  last;
  logic  empty;  // with last: the window holds no continual pilot

  modport gen(
      input start,
      output valid,
      input ready,
      output span,
      output sign,
      output last,
      output empty
  );
  modport acq(
      output start,
      input valid,
      output ready,
      input span,
      input sign,
      input last,
      input empty
  );

endinterface
