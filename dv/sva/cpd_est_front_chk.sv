// =============================================================================
// cpd_est_front_chk.sv : front end credits and result queue
// =============================================================================

module cpd_est_front_chk #(
    parameter int unsigned STAGES   = 6,
    parameter int unsigned CREDITS  = 8,
    parameter int unsigned CREDIT_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                symbol_start,
    input logic                accept,
    input logic                enable,
    input logic                push,
    input logic                pop,
    input logic [  STAGES-1:0] stage_valid,
    input logic [CREDIT_W-1:0] credit_used,
    input logic [CREDIT_W-1:0] queue_count
);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    credit_used <= CREDIT_W'(CREDITS))
  else $error("front end holds %0d credits", credit_used);

  a_credit_cover :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
    credit_used == CREDIT_W'($countones(
      stage_valid
  )) + queue_count)
  else $error("front end credits %0d do not match the cells in flight", credit_used);

  a_accept_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) accept |-> enable)
  else $error("front end took a cell without a credit");

  // ---------------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------------
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    push |-> queue_count < CREDIT_W'(CREDITS) || pop)
  else $error("front end result queue overflow");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> queue_count != '0)
  else $error("front end result queue popped empty");

  c_credits_out :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) !enable);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    queue_count == CREDIT_W'(CREDITS));

endmodule
