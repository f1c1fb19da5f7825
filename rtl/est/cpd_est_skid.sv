// =============================================================================
// cpd_est_skid.sv : two-entry register stage with registered ready
// =============================================================================

module cpd_est_skid #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             take;
  logic             load;

  // The ready only drops while the second entry is full, so the sender never
  // sees the late ready of the receiver.
  assign in_ready = !skid_valid;
  assign take     = in_valid && !skid_valid;
  assign load     = !out_valid || out_ready;

  // Entry flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (load) begin
      out_valid  <= skid_valid || take;
      skid_valid <= 1'b0;
    end else if (take) begin
      skid_valid <= 1'b1;
    end
  end

  // Entry data
  always_ff @(posedge clk) begin
    if (load) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
    if (take && !load) begin
      skid_data <= in_data;
    end
  end

endmodule
