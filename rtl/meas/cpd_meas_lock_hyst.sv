// =============================================================================
// cpd_meas_lock_hyst.sv : lock flag with hysteresis in symbols
// =============================================================================

module cpd_meas_lock_hyst (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       clear,
    input  logic       judge,
    input  logic       good,
    input  logic       bad,
    input  logic [3:0] lock_count,
    input  logic [3:0] loss_count,
    output logic       locked
);

  logic [3:0] good_run;
  logic [3:0] bad_run;
  logic [3:0] good_next;
  logic [3:0] bad_next;
  logic [3:0] lock_need;
  logic [3:0] loss_need;

  // A count of 0 acts as 1
  assign lock_need = (lock_count == '0) ? 4'd1 : lock_count;
  assign loss_need = (loss_count == '0) ? 4'd1 : loss_count;
  assign good_next = (good_run == '1) ? good_run : good_run + 1'b1;
  assign bad_next  = (bad_run == '1) ? bad_run : bad_run + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      good_run <= '0;
      bad_run  <= '0;
      locked   <= 1'b0;
    end else if (judge && good) begin
      good_run <= good_next;
      bad_run  <= '0;
      if (good_next >= lock_need) begin
        locked <= 1'b1;
      end
    end else if (judge && bad) begin
      bad_run  <= bad_next;
      good_run <= '0;
      if (bad_next >= loss_need) begin
        locked <= 1'b0;
      end
    end
  end

endmodule
