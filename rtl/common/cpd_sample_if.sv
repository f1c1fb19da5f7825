// =============================================================================
// cpd_sample_if.sv : strobed complex samples, never stalled
// =============================================================================

interface cpd_sample_if #(
    parameter int unsigned WIDTH = 12
);

  logic                    valid;
  logic signed [WIDTH-1:0] i;
  logic signed [WIDTH-1:0] q;

  modport src(output valid, output i, output q);
  modport snk(input valid, input i, input q);

endinterface
