// =============================================================================
// cpd_est_skid_chk.sv : register stage order, loss and registered ready
// =============================================================================

module cpd_est_skid_chk #(
    parameter int unsigned WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  logic             in_fire;
  logic             out_fire;
  logic [      1:0] count;
  logic [      1:0] after_pop;
  logic [WIDTH-1:0] expected  [2];

  assign in_fire   = in_valid && in_ready;
  assign out_fire  = out_valid && out_ready;
  assign after_pop = count - 2'(out_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= after_pop + 2'(in_fire);
      if (out_fire) begin
        expected[0] <= expected[1];
      end
      if (in_fire) begin
        expected[after_pop[0]] <= in_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> !out_valid && !skid_valid)
  else $error("register stage holds an entry after reset");

  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_ready == !skid_valid)
  else $error("register stage ready does not follow its second entry");

  a_skid_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) skid_valid |-> out_valid)
  else $error("second entry full while the output is empty");

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    count == 2'(out_valid) + 2'(skid_valid))
  else $error("register stage entries differ from the %0d taken and not given", count);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> out_data == expected[0])
  else $error("register stage output out of order");

  a_stall_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("register stage output changed while stalled");

  c_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) skid_valid);

  c_pass_through :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_fire && out_fire);

endmodule
