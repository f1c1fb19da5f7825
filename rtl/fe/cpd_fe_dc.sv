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
    input logic       [SHIFT4_W-1:0] shift,
    input fe_sample_t                value_i,
    input fe_sample_t                value_q,

    // pilot hold
    input logic                    bw6,
    input carrier_t                window_start,
    input logic signed [NCO_W-1:0] word,

    output logic       out_valid,
    output fe_sample_t out_i,
    output fe_sample_t out_q,
    output fe_sample_t offset_i,
    output fe_sample_t offset_q
);

  localparam int unsigned LIFT_W = $clog2(DC_LIFT + 1);

  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;

  in_sample_t              sample       [2];
  fe_sample_t              value        [2];
  fe_sample_t              offset       [2];
  fe_sample_t              diff         [2];
  fe_sample_t              result       [2];
  dc_acc_t                 acc          [2];

  logic                    update_valid;
  logic                    update_wait;
  logic                    update_last;
  logic       [LIFT_W-1:0] update_lift;
  logic                    hold_valid;
  logic                    hold;

  assign sample[0] = in_i;
  assign sample[1] = in_q;
  assign value[0]  = value_i;
  assign value[1]  = value_q;

  // ---------------------------------------------------------------------------
  // Pilot at tuner 0 Hz
  // ---------------------------------------------------------------------------
  cpd_fe_dc_hold u_hold (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(in_valid),
      .word        (word),
      .bw6         (bw6),
      .window_start(window_start),
      .hold_valid  (hold_valid),
      .hold        (hold)
  );

  // ---------------------------------------------------------------------------
  // Correction and loop
  // ---------------------------------------------------------------------------
  for (genvar n = 0; n < 2; n++) begin : g_part

    // Correction in use
    assign offset[n] = override ? value[n] : acc[n][DC_ACC_W-1-:FE_W];
    assign diff[n]   = saturate((wide_t'(sample[n]) <<< IN_SHIFT) - wide_t'(offset[n]));

    always_ff @(posedge clk) begin
      if (in_valid) begin
        result[n] <= diff[n];
      end
    end

    // The update lands three clocks after the sample, together with its hold
    // decision. Samples are at least four clocks apart, so the next sample
    // still sees it.
    always_ff @(posedge clk) begin
      if (!rst_n || override || (hold_valid && hold)) begin
        acc[n] <= dc_acc_t'(value[n]) <<< DC_FRAC;
      end else if (update_last) begin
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
      update_wait  <= 1'b0;
      update_last  <= 1'b0;
    end else begin
      out_valid    <= in_valid;
      update_valid <= in_valid && !freeze && !override;
      update_wait  <= update_valid;
      update_last  <= update_wait;
    end
  end

  assign out_i    = result[0];
  assign out_q    = result[1];
  assign offset_i = offset[0];
  assign offset_q = offset[1];

endmodule
