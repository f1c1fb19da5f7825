// =============================================================================
// cpd_meas_chk.sv : measurement handshake and scheduling invariants
// =============================================================================

module cpd_meas_chk
  import cpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic window_req,
    input logic window_valid,
    input logic cell_take,
    input logic cell_first,
    input span_t cell_span,
    input logic mer_evaluating,
    input logic accumulating,
    input logic echo_evaluating,
    input logic echo_accumulating,
    input logic cir_valid,
    input logic cir_ready,
    input logic cir_last,
    input logic cir_abort,
    input logic [9:0] cir_bin,
    input logic mer_event,
    input logic ingress_event
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Every window request answered in the next clock, and only then
  a_window_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) window_req |=> window_valid)
  else $error("measurement window request not answered in the next clock");

  a_window_unasked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) window_valid |-> $past(window_req))
  else $error("measurement window answer without a request");

  // Cells arrive in span order
  span_t expected_span_q;
  logic  open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q          <= 1'b0;
      expected_span_q <= '0;
    end else if (cell_take) begin
      open_q          <= (cell_span != span_t'(SPAN_CELLS - 1));
      expected_span_q <= cell_span + 1'b1;
    end
  end

  a_cell_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cell_take && open_q |-> !cell_first && cell_span == expected_span_q)
  else $error("measured cells out of span order");

  a_cell_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cell_take && !open_q |-> cell_first && cell_span == '0)
  else $error("measured symbol without its first cell");

  // A MER evaluation ends before the next period's cells are accumulated
  a_mer_schedule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(mer_evaluating && accumulating))
  else $error("MER evaluation overlaps the next period");

  // An echo evaluation ends before the next period's bins are accumulated
  a_echo_schedule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(echo_evaluating && echo_accumulating))
  else $error("echo evaluation overlaps the next period");

  // CIR bins in order within a block
  logic [9:0] next_bin_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_bin_q <= '0;
    end else if (cir_abort) begin
      next_bin_q <= '0;
    end else if (cir_valid && cir_ready) begin
      next_bin_q <= cir_last ? '0 : cir_bin + 1'b1;
    end
  end

  a_cir_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cir_valid && cir_ready |-> cir_bin == next_bin_q && cir_last == (cir_bin == 10'd1023))
  else $error("CIR bins out of order");

  a_ingress_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ingress_event |-> mer_event)
  else $error("ingress event outside a MER update");

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !cir_ready)
  else $error("CIR bins taken during reset");

  c_window_during_mer :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) window_req && mer_evaluating);

  c_window_during_echo :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) window_req && echo_evaluating);

endmodule
