// =============================================================================
// cpd_fe_dc_chk.sv : DC report ratio, queue and apply point
// =============================================================================

module cpd_fe_dc_chk #(
    parameter int unsigned INDEX_W      = 16,
    parameter int unsigned RATIO_CLOCKS = 800
) (
    input logic               clk,
    input logic               rst_n,
    input logic               two_d,
    input logic               report_valid,
    input logic               busy,
    input logic               update_pending,
    input logic               drop_busy,
    input logic               drop_full,
    input logic               drop_late,
    input logic               head_due,
    input logic               armed,
    input logic               apply,
    input logic [INDEX_W-1:0] lookup_base,
    input logic [INDEX_W-1:0] sample_index
);

  // The unit reset comes from a register, so the checks wait for a clock of it
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic [INDEX_W-1:0] lead;
  int unsigned        busy_clocks;

  always @(posedge clk) begin
    if (!rst_n || !busy) begin
      busy_clocks <= 0;
    end else begin
      busy_clocks <= busy_clocks + 1;
    end
  end

  assign lead = lookup_base - sample_index;

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  a_report_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) report_valid |=> !report_valid)
  else $error("cpd_fe_dc_chk: report held for more than one clock");

  a_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !drop_busy)
  else $error("cpd_fe_dc_chk: report arrived while the divider was busy");

  a_formed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy_clocks < RATIO_CLOCKS)
  else $error("cpd_fe_dc_chk: ratio unit busy for %0d clocks", busy_clocks);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !drop_full)
  else $error("cpd_fe_dc_chk: ratio formed with two ratios waiting");

  // In two-dimensional mode preambles after a symbol delay its report past
  // its boundary, and the entry is dropped by rule.
  a_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || two_d) !drop_late)
  else $error("cpd_fe_dc_chk: ratio formed after the boundary it applies at");

  // ---------------------------------------------------------------------------
  // Apply point
  // ---------------------------------------------------------------------------
  a_updated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_due |-> !update_pending)
  else $error("cpd_fe_dc_chk: entry armed before the estimate took the last step");

  a_one_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_due |-> !armed)
  else $error("cpd_fe_dc_chk: ratio armed while the previous one waits");

  a_sample_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_due |-> lead != '0 && !lead[INDEX_W-1])
  else $error("cpd_fe_dc_chk: apply sample %0d already accepted", lookup_base);

  a_apply_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apply |-> armed)
  else $error("cpd_fe_dc_chk: ratio applied without being armed");

endmodule
