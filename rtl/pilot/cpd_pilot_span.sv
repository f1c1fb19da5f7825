// =============================================================================
// cpd_pilot_span.sv : signal edges and notches of one carrier
// =============================================================================

module cpd_pilot_span
  import cpd_pkg::*;
#(
    localparam int unsigned KL1_POS_W = 12
) (
    input  carrier_t                   carrier,
    input  logic       [KL1_POS_W-1:0] kl1_position,
    input  carrier_t                   kmin,
    input  carrier_t                   kmax,
    input  notch_cfg_t [NUM_NOTCH-1:0] notch,
    output logic                       is_null,
    output logic                       is_edge,
    output logic                       is_cp
);

  logic [NUM_NOTCH-1:0] in_notch;
  logic [NUM_NOTCH-1:0] beside_notch;
  logic                 outside;

  // Notches compared in parallel
  always_comb begin
    for (int n = 0; n < NUM_NOTCH; n++) begin
      in_notch[n] = notch[n].enable && (carrier >= notch[n].start) && (carrier <= notch[n].stop);
      beside_notch[n] = notch[n].enable &&
          ((carrier + 1'b1 == notch[n].start) || (carrier == notch[n].stop + 1'b1));
    end
  end

  // Table 21.63 positions
  always_comb begin
    is_cp = 1'b0;
    for (int c = 0; c < NUM_CP; c++) begin
      is_cp = is_cp | (kl1_position == CP_INDEX[c]);
    end
  end

  assign outside = (carrier < kmin) || (carrier > kmax);
  assign is_null = outside || (|in_notch);
  assign is_edge = (carrier == kmin) || (carrier == kmax) || (|beside_notch);

endmodule
