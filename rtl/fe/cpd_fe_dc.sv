// =============================================================================
// cpd_fe_dc.sv : DC offset removal loop
// =============================================================================

module cpd_fe_dc
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input in_sample_t in_i,
    input in_sample_t in_q,

    input logic                      freeze,
    input logic                      override,
    input carrier_t                  window_start,
    input logic       [SHIFT4_W-1:0] shift,
    input fe_sample_t                value_i,
    input fe_sample_t                value_q,

    output logic       out_valid,
    output fe_sample_t out_i,
    output fe_sample_t out_q,
    output fe_sample_t offset_i,
    output fe_sample_t offset_q
);

  localparam int unsigned LIFT_W = $clog2(DC_LIFT + 1);
  localparam int unsigned SIXTEENTHS_W = CARRIER_W - 4;
  localparam carrier_t CENTRE_OFFSET = CARRIER_W'(SPAN_HALF - SPAN_MARGIN);

  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;

  in_sample_t              sample       [2];
  fe_sample_t              value        [2];
  fe_sample_t              offset       [2];
  fe_sample_t              diff         [2];
  fe_sample_t              result       [2];
  dc_acc_t                 acc          [2];

  logic                    update_valid;
  logic       [LIFT_W-1:0] update_lift;

  // ---------------------------------------------------------------------------
  // Centre carrier check
  // ---------------------------------------------------------------------------

  // A pilot on the carrier at 0 Hz whose phase returns every symbol (CP on a
  // multiple of 64) or every fourth symbol (SP on a multiple of 48) looks like
  // tuner DC, so the loop holds for such a window instead of removing it.
  function automatic logic [1:0] modulo3(input logic [SIXTEENTHS_W-1:0] number);
    logic [1:0] residue;
    logic [2:0] step;
    residue = 2'd0;
    for (int bit_index = SIXTEENTHS_W - 1; bit_index >= 0; bit_index--) begin
      step = {residue, number[bit_index]};
      unique case (step)
        3'b000:  residue = 2'd0;
        3'b001:  residue = 2'd1;
        3'b010:  residue = 2'd2;
        3'b011:  residue = 2'd0;
        3'b100:  residue = 2'd1;
        3'b101:  residue = 2'd2;
        default: residue = 2'd0;
      endcase
    end
    return residue;
  endfunction

  carrier_t centre;
  logic     centre_held;

  assign centre = window_start + CENTRE_OFFSET;

  // The window is static while the datapath runs
  always_ff @(posedge clk) begin
    centre_held <= (centre[5:0] == '0) ||
        ((centre[3:0] == '0) && (modulo3(centre[CARRIER_W-1:4]) == 2'd0));
  end

  // ---------------------------------------------------------------------------
  // Correction and loop
  // ---------------------------------------------------------------------------
  assign sample[0] = in_i;
  assign sample[1] = in_q;
  assign value[0]  = value_i;
  assign value[1]  = value_q;

  for (genvar n = 0; n < 2; n++) begin : g_part

    // Correction in use
    assign offset[n] = override ? value[n] : acc[n][DC_ACC_W-1-:FE_W];
    assign diff[n]   = saturate((wide_t'(sample[n]) <<< IN_SHIFT) - wide_t'(offset[n]));

    always_ff @(posedge clk) begin
      if (in_valid) begin
        result[n] <= diff[n];
      end
    end

    // Offset estimate, updated from the registered difference one clock after
    // the sample, which is still well before the next sample
    always_ff @(posedge clk) begin
      if (!rst_n || override) begin
        acc[n] <= dc_acc_t'(value[n]) <<< DC_FRAC;
      end else if (update_valid) begin
        acc[n] <= acc[n] + (dc_acc_t'(result[n]) <<< update_lift);
      end
    end

  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      update_lift <= LIFT_W'(DC_LIFT) - LIFT_W'(shift);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      out_valid    <= in_valid;
      update_valid <= in_valid && !freeze && !override && !centre_held;
    end
  end

  assign out_i    = result[0];
  assign out_q    = result[1];
  assign offset_i = offset[0];
  assign offset_q = offset[1];

endmodule
