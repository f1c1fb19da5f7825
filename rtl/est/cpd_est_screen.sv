// =============================================================================
// cpd_est_screen.sv : screen of the pilots at one segment end
// =============================================================================

module cpd_est_screen
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          symbol_start,
    input  logic                          start,
    input  logic                          right,
    input  logic     [SCREEN_COUNT_W-1:0] held,
    input  complex_t [   SCREEN_HOLD-1:0] pilots,
    // edge pilot anchoring the side, off the grid
    input  logic                          edge_valid,
    input  logic     [SCREEN_PHASE_W-1:0] edge_phase,
    input  complex_t                      edge_value,
    output logic                          done,
    output logic     [  SLOPE_PILOTS-1:0] flag,
    output complex_t [  SLOPE_PILOTS-1:0] value,
    output logic                          edge_flag
);

  localparam int unsigned GRID_SLOTS = SLOPE_PILOTS + 2;
  localparam int unsigned EDGE_SLOT = GRID_SLOTS;
  localparam int unsigned SLOTS = GRID_SLOTS + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned TAP_W = $clog2(SCREEN_TAPS);
  localparam int unsigned INDEX_W = SCREEN_COUNT_W + 1;
  localparam int unsigned PTR_W = SCREEN_COUNT_W;
  localparam int unsigned PRODUCT_W = EST_W + SCREEN_COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 3;
  localparam int unsigned DIFF_W_S = EST_W + 1;
  localparam int unsigned ERROR_W = 2 * DIFF_W_S;
  localparam int unsigned POWER_W = 2 * EST_W;
  localparam int unsigned LIMIT_W = ERROR_W + 7;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DIFF_W_S-1:0] screen_diff_t;

  // Saturate a rounded sum to the estimate width
  function automatic est_sample_t round_sat(input sum_t sum);
    sum_t magnitude;
    sum_t rounded;
    magnitude = (sum < 0) ? -sum : sum;
    magnitude = (magnitude + SUM_W'(1 << (SCREEN_FRAC - 1))) >>> SCREEN_FRAC;
    rounded   = (sum < 0) ? -magnitude : magnitude;
    if (rounded > sum_t'(2 ** (EST_W - 1) - 1)) begin
      round_sat = est_sample_t'(2 ** (EST_W - 1) - 1);
    end else if (rounded < -sum_t'(2 ** (EST_W - 1))) begin
      round_sat = est_sample_t'(-(2 ** (EST_W - 1)));
    end else begin
      round_sat = est_sample_t'(rounded);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Slot and tap sequence
  // ---------------------------------------------------------------------------
  // Slot k is the pilot k places in from the segment end, predicted from the
  // three pilots further in, and the last slot is the edge pilot outside them.
  // Pilots are held newest first. The indices wrap only in slots that are not
  // valid and, for the edge slot of the right side, to the place below pilot 0.
  logic                              busy;
  logic                              side_right;
  logic         [        SLOT_W-1:0] slot;
  logic         [         TAP_W-1:0] tap;
  logic                              last_tap;
  logic                              last_slot;
  logic                              edge_slot;
  logic         [         PTR_W-1:0] centre;
  logic         [         PTR_W-1:0] tap_index;
  logic                              slot_valid;
  logic         [SCREEN_PHASE_W-1:0] phase;
  screen_coef_t                      table_re;
  screen_coef_t                      table_im;

  assign last_tap = (tap == TAP_W'(SCREEN_TAPS - 1));
  assign last_slot = (slot == SLOT_W'(SLOTS - 1));
  assign edge_slot = (slot == SLOT_W'(EDGE_SLOT));
  assign phase = edge_slot ? edge_phase : SCREEN_PHASE_W'(SCREEN_GRID_PHASE);

  always_comb begin
    if (edge_slot) begin
      centre     = side_right ? '1 : held;
      slot_valid = edge_valid && held >= PTR_W'(SCREEN_TAPS);
    end else begin
      centre     = side_right ? PTR_W'(slot) : held - PTR_W'(slot) - 1'b1;
      slot_valid = (INDEX_W'(slot) + INDEX_W'(SCREEN_TAPS + 1)) <= INDEX_W'(held);
    end
  end

  assign tap_index = side_right ? centre + PTR_W'(tap) + 1'b1 : centre - PTR_W'(tap) - 1'b1;

  cpd_est_screen_rom u_rom (
      .phase  (phase),
      .tap    (tap),
      .coef_re(table_re),
      .coef_im(table_im)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      busy       <= 1'b0;
      side_right <= 1'b0;
      slot       <= '0;
      tap        <= '0;
    end else if (start) begin
      busy       <= 1'b1;
      side_right <= right;
      slot       <= '0;
      tap        <= '0;
    end else if (busy) begin
      tap <= last_tap ? '0 : tap + 1'b1;
      if (last_tap) begin
        slot <= slot + 1'b1;
        if (last_slot) begin
          busy <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap values and coefficients, registered
  // ---------------------------------------------------------------------------
  // The right side predicts from below with the conjugate coefficients
  logic                      p0_valid;
  logic                      p0_first;
  logic                      p0_last;
  logic         [SLOT_W-1:0] p0_slot;
  complex_t                  tap_value;
  complex_t                  centre_value;
  screen_coef_t              coef_re;
  screen_coef_t              coef_im;

  always_ff @(posedge clk) begin
    tap_value <= slot_valid ? pilots[tap_index] : '0;
    if (!slot_valid) begin
      centre_value <= '0;
    end else if (edge_slot) begin
      centre_value <= edge_value;
    end else begin
      centre_value <= pilots[centre];
    end
    coef_re  <= table_re;
    coef_im  <= side_right ? -table_im : table_im;
    p0_first <= (tap == '0);
    p0_last  <= last_tap;
    p0_slot  <= slot;
  end

  // ---------------------------------------------------------------------------
  // Products, one complex tap per clock
  // ---------------------------------------------------------------------------
  product_t              product_ii;
  product_t              product_qq;
  product_t              product_iq;
  product_t              product_qi;
  logic                  p1_valid;
  logic                  p1_first;
  logic                  p1_last;
  logic     [SLOT_W-1:0] p1_slot;
  complex_t              p1_centre;

  always_ff @(posedge clk) begin
    product_ii <= product_t'(coef_re) * product_t'(tap_value.i);
    product_qq <= product_t'(coef_im) * product_t'(tap_value.q);
    product_iq <= product_t'(coef_re) * product_t'(tap_value.q);
    product_qi <= product_t'(coef_im) * product_t'(tap_value.i);
    p1_first   <= p0_first;
    p1_last    <= p0_last;
    p1_slot    <= p0_slot;
    p1_centre  <= centre_value;
  end

  // ---------------------------------------------------------------------------
  // Complex tap product
  // ---------------------------------------------------------------------------
  sum_t                  tap_re;
  sum_t                  tap_im;
  logic                  tap_valid;
  logic                  tap_first;
  logic                  tap_last;
  logic     [SLOT_W-1:0] tap_slot;
  complex_t              tap_centre;

  always_ff @(posedge clk) begin
    tap_re     <= sum_t'(product_ii) - sum_t'(product_qq);
    tap_im     <= sum_t'(product_iq) + sum_t'(product_qi);
    tap_first  <= p1_first;
    tap_last   <= p1_last;
    tap_slot   <= p1_slot;
    tap_centre <= p1_centre;
  end

  // ---------------------------------------------------------------------------
  // Sum over the taps
  // ---------------------------------------------------------------------------
  sum_t                  sum_re;
  sum_t                  sum_im;
  logic                  p2_valid;
  logic     [SLOT_W-1:0] p2_slot;
  complex_t              p2_centre;

  always_ff @(posedge clk) begin
    if (tap_valid) begin
      sum_re <= (tap_first ? '0 : sum_re) + tap_re;
      sum_im <= (tap_first ? '0 : sum_im) + tap_im;
    end
    p2_slot   <= tap_slot;
    p2_centre <= tap_centre;
  end

  // ---------------------------------------------------------------------------
  // Prediction, error and predicted power
  // ---------------------------------------------------------------------------
  complex_t                      predicted;
  complex_t                      p3_centre;
  logic                          p3_valid;
  logic         [    SLOT_W-1:0] p3_slot;
  screen_diff_t                  diff_i;
  screen_diff_t                  diff_q;
  logic                          p4_valid;
  logic         [    SLOT_W-1:0] p4_slot;
  complex_t                      p4_predicted;
  logic         [2*DIFF_W_S-1:0] square_i;
  logic         [2*DIFF_W_S-1:0] square_q;
  logic         [   POWER_W-1:0] power_i;
  logic         [   POWER_W-1:0] power_q;
  logic                          p5_valid;
  logic         [    SLOT_W-1:0] p5_slot;

  always_ff @(posedge clk) begin
    predicted.i  <= round_sat(sum_re);
    predicted.q  <= round_sat(sum_im);
    p3_centre    <= p2_centre;
    p3_slot      <= p2_slot;

    diff_i       <= screen_diff_t'(p3_centre.i) - screen_diff_t'(predicted.i);
    diff_q       <= screen_diff_t'(p3_centre.q) - screen_diff_t'(predicted.q);
    p4_predicted <= predicted;
    p4_slot      <= p3_slot;

    square_i     <= (2 * DIFF_W_S)'(diff_i * diff_i);
    square_q     <= (2 * DIFF_W_S)'(diff_q * diff_q);
    power_i      <= POWER_W'(p4_predicted.i * p4_predicted.i);
    power_q      <= POWER_W'(p4_predicted.q * p4_predicted.q);
    p5_slot      <= p4_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      p0_valid  <= 1'b0;
      p1_valid  <= 1'b0;
      tap_valid <= 1'b0;
      p2_valid  <= 1'b0;
      p3_valid  <= 1'b0;
      p4_valid  <= 1'b0;
      p5_valid  <= 1'b0;
    end else begin
      p0_valid  <= busy;
      p1_valid  <= p0_valid;
      tap_valid <= p1_valid;
      p2_valid  <= tap_valid && tap_last;
      p3_valid  <= p2_valid;
      p4_valid  <= p3_valid;
      p5_valid  <= p4_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Results by slot
  // ---------------------------------------------------------------------------
  logic     [ERROR_W-1:0] error   [       SLOTS];
  logic     [  POWER_W:0] power   [       SLOTS];
  complex_t               estimate[SLOPE_PILOTS];

  always_ff @(posedge clk) begin
    if (p4_valid && p4_slot < SLOT_W'(SLOPE_PILOTS)) begin
      estimate[p4_slot] <= p4_predicted;
    end
    if (p5_valid) begin
      error[p5_slot] <= ERROR_W'(square_i) + ERROR_W'(square_q);
      power[p5_slot] <= (POWER_W + 1)'(power_i) + (POWER_W + 1)'(power_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Decision against the two pilots further in
  // ---------------------------------------------------------------------------
  // The edge pilot is judged against the two grid pilots nearest it
  logic                    decide;
  logic [     ERROR_W-1:0] reference      [SLOPE_PILOTS];
  logic [SLOPE_PILOTS-1:0] judged;
  logic [     ERROR_W-1:0] edge_reference;
  logic                    edge_judged;

  always_comb begin
    for (int k = 0; k < SLOPE_PILOTS; k++) begin
      reference[k] = (error[k+1] > error[k+2]) ? error[k+1] : error[k+2];
      judged[k] = (INDEX_W'(k) + INDEX_W'(SCREEN_TAPS + 3)) <= INDEX_W'(held);
    end
    edge_reference = (error[0] > error[1]) ? error[0] : error[1];
    edge_judged = edge_valid && held >= PTR_W'(SCREEN_TAPS + 2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      decide    <= 1'b0;
      done      <= 1'b0;
      flag      <= '0;
      edge_flag <= 1'b0;
    end else begin
      decide <= p5_valid && (p5_slot == SLOT_W'(SLOTS - 1));
      done   <= decide;
      if (start) begin
        flag      <= '0;
        edge_flag <= 1'b0;
      end else if (decide) begin
        for (int k = 0; k < SLOPE_PILOTS; k++) begin
          flag[k] <= judged[k] &&
                     LIMIT_W'(error[k]) > (LIMIT_W'(reference[k]) << 6) &&
                     LIMIT_W'(error[k]) > LIMIT_W'(power[k] >> 2);
        end
        edge_flag <= edge_judged &&
                     LIMIT_W'(error[EDGE_SLOT]) > (LIMIT_W'(edge_reference) << 6) &&
                     LIMIT_W'(error[EDGE_SLOT]) > LIMIT_W'(power[EDGE_SLOT] >> 2);
      end
    end
  end

  for (genvar k = 0; k < SLOPE_PILOTS; k++) begin : g_value
    assign value[k] = estimate[k];
  end

endmodule
