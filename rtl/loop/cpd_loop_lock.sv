// =============================================================================
// cpd_loop_lock.sv : lock flag with hysteresis in updates
// =============================================================================

module cpd_loop_lock
  import cpd_loop_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic judge,
    input  logic in_bounds,
    output logic locked
);

  logic [LOCK_COUNT_W-1:0] in_count;
  logic [LOCK_COUNT_W-1:0] out_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked    <= 1'b0;
      in_count  <= '0;
      out_count <= '0;
    end else if (judge && in_bounds) begin
      out_count <= '0;
      if (in_count == LOCK_COUNT_W'(LOCK_COUNT - 1)) begin
        locked <= 1'b1;
      end else begin
        in_count <= in_count + 1'b1;
      end
    end else if (judge) begin
      in_count <= '0;
      if (out_count == LOCK_COUNT_W'(LOCK_COUNT - 1)) begin
        locked <= 1'b0;
      end else begin
        out_count <= out_count + 1'b1;
      end
    end
  end

endmodule
