// =============================================================================
// cpd_eq_chk.sv : equalizer handshake and credit invariants
// =============================================================================

module cpd_eq_chk
  import cpd_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input out_sample_t                out_i,
    input out_sample_t                out_q,
    input logic        [WEIGHT_W-1:0] out_weight,
    input span_t                      out_span,
    input logic                       out_last,
    input logic        [         4:0] committed
);

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("equalizer withdrew a presented cell");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_i, out_q, out_weight, out_span, out_last}
  ))
  else $error("equalizer changed a presented cell");

  // Credit never exceeds the output FIFO
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= 5'(FIFO_DEPTH))
  else $error("equalizer committed more cells than its FIFO holds");

  // No acceptance during reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("equalizer ready during reset");

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
