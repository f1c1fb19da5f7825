// =============================================================================
// cpd_axis_chk.sv : AXI4-Stream master protocol checker
// =============================================================================

module cpd_axis_chk #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned USER_W = 48
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tlast
);

  logic stalled;

  assign stalled = tvalid && !tready;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // The output register is cleared by the reset edge, so TVALID is low from the
  // cycle after the first reset cycle on.
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !tvalid)
  else $error("cpd_axis_chk: TVALID high after a reset cycle");

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> tvalid)
  else $error("cpd_axis_chk: TVALID withdrawn before TREADY");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("cpd_axis_chk: payload changed while stalled");

  a_last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tlast |-> tvalid)
  else $error("cpd_axis_chk: TLAST without TVALID");

  // ---------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("cpd_axis_chk: TVALID unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("cpd_axis_chk: TREADY unknown");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else $error("cpd_axis_chk: payload unknown while TVALID");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stalled ##1 tvalid && tready);
  c_last :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready && tlast);

endmodule
