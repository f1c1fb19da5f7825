// =============================================================================
// cpd_eq_chk.sv : equalizer handshake and credit invariants
// =============================================================================

module cpd_eq_chk
  import cpd_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 10,
    localparam int unsigned COUNT_W    = $clog2(FIFO_DEPTH + 1)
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
    input logic                       out_erased,
    input span_t                      out_span,
    input logic                       out_last,
    input logic        [         4:0] committed,
    input logic                       fifo_push,
    input logic                       fifo_pop,
    input logic        [ COUNT_W-1:0] fifo_count
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && !out_ready |=> out_valid)
  else $error("equalizer withdrew a presented cell");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && !out_ready |=> $stable(
      {out_i, out_q, out_weight, out_erased, out_span, out_last}
  ))
  else $error("equalizer changed a presented cell");

  // An erasure leaves with weight 0
  a_erased_weight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && out_erased |-> out_weight == '0)
  else $error("equalizer erased a cell of nonzero weight");

  // Credit never exceeds the output FIFO
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) committed <= 5'(FIFO_DEPTH))
  else $error("equalizer committed more cells than its FIFO holds");

  // Output FIFO bounds
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_push |-> fifo_count < COUNT_W'(FIFO_DEPTH))
  else $error("equalizer output FIFO overflow");

  a_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_pop |-> fifo_count != '0)
  else $error("equalizer output FIFO popped while empty");

  // No acceptance during reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("equalizer ready during reset");

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && !out_ready);

endmodule
