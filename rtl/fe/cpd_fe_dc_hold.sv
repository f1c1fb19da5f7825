// =============================================================================
// cpd_fe_dc_hold.sv : DC loop hold for a pilot at tuner 0 Hz
// =============================================================================

module cpd_fe_dc_hold
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        sample_valid,
    input input_index_t                sample_index,
    input logic signed  [   NCO_W-1:0] word,
    input logic                        bw6,
    input carrier_t                    window_start,
    input logic         [DC_AGE_W-1:0] age,
    input logic                        entry_added,

    // Guard of the framed boundaries, from their sample J on
    input logic         guard_set,
    input logic         guard_gi128,
    input logic         boundary_framed,
    input logic         boundary_gi128,
    input input_index_t boundary_base,

    output logic                            hold_valid,
    output logic                            hold,
    output logic                            stop,
    output logic        [    DC_ZONE_W-1:0] zone,
    output logic                            take,
    output carrier_t                        carrier,
    output logic signed [DC_DISTANCE_W-1:0] distance,
    output logic        [    DC_TURN_W-1:0] turn_64,
    output logic        [    DC_TURN_W-1:0] turn_32
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned OFFSET_W = NCO_W + 1;
  localparam int unsigned SCALE_W = 17;
  localparam int unsigned PRODUCT_W = NCO_W + SCALE_W + 1;
  localparam int unsigned SCALE_SHIFT = 16;
  localparam int unsigned CARRIER_FRAC = 11;
  localparam int unsigned TURN_W = 18;
  localparam int unsigned TURN_FINE_W = 16;
  localparam int unsigned TURN_STEP_W = 8;
  localparam int unsigned THIRDS_W = CARRIER_W - 3;

  // 4/3 carriers per word step in the 6 MHz mode, 1 in the 8 MHz mode
  localparam logic signed [SCALE_W:0] SCALE_6M = 18'sd87381;
  localparam carrier_t CENTRE_OFFSET = CARRIER_W'(SPAN_HALF - SPAN_MARGIN);

  // Ns / 32 for Ng = 64 and Ng = 32
  localparam logic [TURN_STEP_W-1:0] STEP_64 = 8'd130;
  localparam logic [TURN_STEP_W-1:0] STEP_32 = 8'd129;

  // 1/16 turn either side of a whole turn, for one step and for four
  localparam logic [TURN_W-1:0] NEAR_LOW = 18'd16384;
  localparam logic [TURN_W-1:0] NEAR_HIGH = 18'd245760;
  localparam logic [TURN_FINE_W-1:0] NEAR4_LOW = 16'd4096;
  localparam logic [TURN_FINE_W-1:0] NEAR4_HIGH = 16'd61440;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  function automatic logic [1:0] modulo3(input logic [THIRDS_W-1:0] number);
    logic [1:0] residue;
    logic [2:0] step;
    residue = 2'd0;
    for (int bit_index = THIRDS_W - 1; bit_index >= 0; bit_index--) begin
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

  function automatic logic near(input logic [TURN_W-1:0] turn);
    return (turn < NEAR_LOW) || (turn > NEAR_HIGH);
  endfunction

  function automatic logic near4(input logic [TURN_FINE_W-1:0] fine);
    return (fine < NEAR4_LOW) || (fine > NEAR4_HIGH);
  endfunction

  // ---------------------------------------------------------------------------
  // Centre carrier, static while the datapath runs
  // ---------------------------------------------------------------------------
  carrier_t centre;

  always_ff @(posedge clk) begin
    centre <= window_start + CENTRE_OFFSET;
  end

  // ---------------------------------------------------------------------------
  // Guard in use
  // ---------------------------------------------------------------------------

  // Without a configured guard both guards are judged until the first framed
  // boundary of the run, whose guard applies from its sample J.
  logic         guard_known;
  logic         guard_short;
  logic         guard_pending;
  logic         pending_short;
  input_index_t pending_index;
  logic         guard_take;

  assign guard_take = guard_pending && sample_valid && sample_index == pending_index;
  assign take       = guard_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_pending <= 1'b0;
    end else if (boundary_framed) begin
      guard_pending <= 1'b1;
    end else if (guard_take) begin
      guard_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (boundary_framed) begin
      pending_short <= boundary_gi128;
      pending_index <= boundary_base;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_known <= guard_set;
      guard_short <= guard_gi128;
    end else if (guard_take) begin
      guard_known <= 1'b1;
      guard_short <= pending_short;
    end
  end

  // ---------------------------------------------------------------------------
  // Offset in carriers * 2^11
  // ---------------------------------------------------------------------------

  // The NCO word register holds the word of a sample throughout the clock that
  // accepts it, because the phase steps by it at the end of that clock.
  logic     offset_valid;
  offset_t  offset;
  product_t scaled;

  assign scaled = product_t'(word) * product_t'(SCALE_6M);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_valid <= 1'b0;
    end else begin
      offset_valid <= sample_valid;
    end
  end

  logic offset_known;
  logic offset_short;

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      offset       <= bw6 ? offset_t'(scaled >>> SCALE_SHIFT) : offset_t'(word);
      offset_known <= guard_known;
      offset_short <= guard_short;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase step per symbol and carriers either side of 0 Hz
  // ---------------------------------------------------------------------------
  logic     [TURN_W-1:0] centre_distance;
  logic     [TURN_W-1:0] step_64;
  logic     [TURN_W-1:0] step_32;
  carrier_t              offset_floor;
  carrier_t              offset_ceiling;

  assign centre_distance = TURN_W'(offset) - {centre[TURN_W-CARRIER_FRAC-1:0], CARRIER_FRAC'(0)};
  assign step_64 = TURN_W'(centre_distance * STEP_64);
  assign step_32 = TURN_W'(centre_distance * STEP_32);
  assign offset_floor = CARRIER_W'(offset >>> CARRIER_FRAC);
  assign offset_ceiling = CARRIER_W'((offset + offset_t'((1 << CARRIER_FRAC) - 1)) >>> CARRIER_FRAC);

  logic                        step_valid;
  logic                        returning_64;
  logic                        returning_32;
  logic                        step_known;
  logic                        step_short;
  carrier_t                    above;
  carrier_t                    below;
  logic     [CARRIER_FRAC-1:0] fraction;
  logic     [      TURN_W-1:0] formed_64;
  logic     [      TURN_W-1:0] formed_32;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= offset_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (offset_valid) begin
      returning_64 <= near(step_64) || near4(step_64[TURN_FINE_W-1:0]);
      returning_32 <= near(step_32) || near4(step_32[TURN_FINE_W-1:0]);
      step_known <= offset_known;
      step_short <= offset_short;
      above <= centre - offset_floor;
      below <= centre - offset_ceiling;
      fraction <= offset[CARRIER_FRAC-1:0];
      formed_64 <= step_64;
      formed_32 <= step_32;
    end
  end

  // ---------------------------------------------------------------------------
  // Hold on the scattered-pilot grid of the guard in use
  // ---------------------------------------------------------------------------
  logic [1:0] above_thirds;
  logic [1:0] below_thirds;
  logic       above_on_12;
  logic       below_on_12;
  logic       above_on_24;
  logic       below_on_24;
  logic       above_on_grid;
  logic       below_on_grid;
  logic       held_on_24;
  logic       returning;

  // A carrier is a multiple of 12 when (2 (k >> 3) + k[2]) mod 3 = 0
  assign above_thirds = modulo3(above[CARRIER_W-1:3]);
  assign below_thirds = modulo3(below[CARRIER_W-1:3]);
  assign above_on_24 = (above[2:0] == '0) && (above_thirds == 2'd0);
  assign below_on_24 = (below[2:0] == '0) && (below_thirds == 2'd0);
  assign above_on_12 = (above[1:0] == '0) && (above_thirds == {1'b0, above[2]});
  assign below_on_12 = (below[1:0] == '0) && (below_thirds == {1'b0, below[2]});

  assign above_on_grid = (step_known && step_short) ? above_on_24 : above_on_12;
  assign below_on_grid = (step_known && step_short) ? below_on_24 : below_on_12;
  assign held_on_24 = above_on_grid ? above_on_24 : below_on_24;

  always_comb begin
    if (!step_known) begin
      returning = returning_64 || (held_on_24 && returning_32);
    end else if (step_short) begin
      returning = returning_32;
    end else begin
      returning = returning_64;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else begin
      hold_valid <= step_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
      stop <= 1'b0;
    end else if (step_valid) begin
      hold <= above_on_grid || below_on_grid;
      stop <= returning && (above_on_grid || below_on_grid);
    end
  end

  // The held carrier lies fraction above 0 Hz when it is the carrier above,
  // and one carrier less when it is the carrier below. At a whole number of
  // carriers both are the carrier at 0 Hz.
  always_ff @(posedge clk) begin
    if (step_valid) begin
      carrier <= above_on_grid ? above : below;
      distance <= (above_on_grid || fraction == '0) ? DC_DISTANCE_W'(fraction) :
                  DC_DISTANCE_W'(fraction) - DC_DISTANCE_W'(1 << CARRIER_FRAC);
      turn_64 <= formed_64;
      turn_32 <= formed_32;
    end
  end

  // ---------------------------------------------------------------------------
  // Zone near 0 Hz
  // ---------------------------------------------------------------------------
  localparam int unsigned REACH_FRAC = 10;
  localparam int unsigned REACH_W = REACH_FRAC + 1;
  localparam int unsigned NEAR_SCALED_W = CARRIER_FRAC + 3;
  localparam int unsigned REACH_SLOPE = 13;  // f = 13 t / 8, above 1024 sin(pi t / 2048)
  localparam int unsigned REACH_SHIFT = 3;
  localparam int unsigned ZONE_PRODUCT_W = REACH_W + DC_ZONE_W;
  localparam logic [REACH_W-1:0] REACH_MAX = REACH_W'(1 << REACH_FRAC);
  localparam logic [ZONE_PRODUCT_W-1:0] ZONE_ROUND = ZONE_PRODUCT_W'((1 << REACH_FRAC) - 1);

  // Half-width W by the age q, for the 8 MHz and the 6 MHz symbol
  function automatic logic [DC_ZONE_W-1:0] zone_width(input logic six,
                                                      input logic [DC_AGE_W-1:0] q);
    logic [DC_ZONE_W-1:0] width;
    unique case (q)
      5'd14:   width = six ? 6'd52 : 6'd45;
      5'd15:   width = six ? 6'd37 : 6'd32;
      5'd16:   width = six ? 6'd26 : 6'd23;
      5'd17:   width = six ? 6'd19 : 6'd16;
      5'd18:   width = six ? 6'd13 : 6'd12;
      5'd19:   width = six ? 6'd10 : 6'd8;
      5'd20:   width = six ? 6'd7 : 6'd6;
      5'd21:   width = six ? 6'd5 : 6'd4;
      5'd22:   width = six ? 6'd4 : 6'd3;
      5'd23:   width = six ? 6'd3 : 6'd2;
      default: width = 6'd63;
    endcase
    return width;
  endfunction

  logic [  CARRIER_FRAC-1:0] nearest;
  logic [ NEAR_SCALED_W-1:0] nearest_scaled;
  logic [       REACH_W-1:0] reach_full;
  logic [       REACH_W-1:0] reach;
  logic [     DC_ZONE_W-1:0] width;
  logic [ZONE_PRODUCT_W-1:0] zone_product;
  logic [ZONE_PRODUCT_W-1:0] first_product;
  logic [     DC_ZONE_W-1:0] zone_ceiling;
  logic [     DC_ZONE_W-1:0] first_ceiling;

  // Distance of 0 Hz from the nearest carrier, 0 to half a carrier
  assign nearest = offset[CARRIER_FRAC-1] ? -offset[CARRIER_FRAC-1:0] : offset[CARRIER_FRAC-1:0];
  assign nearest_scaled = NEAR_SCALED_W'(nearest) * NEAR_SCALED_W'(REACH_SLOPE) +
      NEAR_SCALED_W'((1 << REACH_SHIFT) - 1);
  assign reach_full = REACH_W'(nearest_scaled >> REACH_SHIFT);

  always_ff @(posedge clk) begin
    if (offset_valid) begin
      reach <= (reach_full > REACH_MAX) ? REACH_MAX : reach_full;
    end
  end

  always_ff @(posedge clk) begin
    width <= zone_width(bw6, age);
  end

  // A held window takes the width of q = 0 until the first report step of
  // the run, because only that step removes the tuner DC there
  always_ff @(posedge clk) begin
    if (step_valid) begin
      zone_product  <= ZONE_PRODUCT_W'(width) * ZONE_PRODUCT_W'(reach);
      first_product <= ZONE_PRODUCT_W'(zone_width(bw6, '0)) * ZONE_PRODUCT_W'(reach);
    end
  end

  assign zone_ceiling  = DC_ZONE_W'((zone_product + ZONE_ROUND) >> REACH_FRAC);
  assign first_ceiling = DC_ZONE_W'((first_product + ZONE_ROUND) >> REACH_FRAC);

  always_comb begin
    if (hold) begin
      zone = entry_added ? '0 : first_ceiling;
    end else if (zone_ceiling == '0) begin
      zone = DC_ZONE_W'(1);
    end else begin
      zone = zone_ceiling;
    end
  end

endmodule
