// =============================================================================
// cpd_fe_dc_hold_chk.sv : guard in use of the DC hold
// =============================================================================

module cpd_fe_dc_hold_chk
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         boundary_framed,
    input input_index_t                 boundary_base,
    input input_index_t                 sample_index,
    input logic                         guard_pending,
    input logic                         hold,
    input logic                         entry_added,
    input logic         [DC_ZONE_W-1:0] zone,
    input logic         [ DC_AGE_W-1:0] age
);

  localparam int unsigned AGE_LAST = DC_COUNT_W - 1;

  // The unit reset comes from a register, so the checks wait for a clock of it
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  input_index_t lead;

  assign lead = boundary_base - sample_index;

  a_guard_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      boundary_framed |-> lead != '0 && !lead[INPUT_INDEX_W-1])
  else $error("cpd_fe_dc_hold_chk: guard for sample %0d already accepted", boundary_base);

  a_guard_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      boundary_framed |-> !guard_pending)
  else $error("cpd_fe_dc_hold_chk: framed boundary before the last guard applied");

  a_zone_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !hold |-> zone != '0)
  else $error("cpd_fe_dc_hold_chk: empty zone without a hold");

  a_zone_entered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hold && entry_added |-> zone == '0)
  else $error("cpd_fe_dc_hold_chk: zone %0d in a held window after a report step", zone);

  a_age_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) age <= DC_AGE_W'(AGE_LAST))
  else $error("cpd_fe_dc_hold_chk: age %0d beyond the count", age);

endmodule
