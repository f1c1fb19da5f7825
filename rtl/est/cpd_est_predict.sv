// =============================================================================
// cpd_est_predict.sv : span-end predictor of the virtual grid points
// =============================================================================

module cpd_est_predict
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        symbol_start,
    // entries leaving the outlier rule, in sequence order
    input  logic                        entry_valid,
    input  complex_t                    entry_value,
    input  logic                        entry_pilot,
    input  logic                        entry_left_first,
    input  logic                        entry_right_first,
    input  logic                        entry_right_predict,
    input  logic     [BANK_COUNT_W-1:0] stored,
    // entries the filter may read
    output logic                        hold,
    output logic     [BANK_COUNT_W-1:0] hold_count,
    // predicted points over the continued ones
    output logic                        point_valid,
    output logic     [  BANK_PTR_W-1:0] point_slot,
    output complex_t                    point_value
);

  localparam int unsigned PRODUCT_W = EST_W + COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + PRED_PILOT_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Pilots after the outlier rule
  // ---------------------------------------------------------------------------
  // Pilot n of the predictor is the n-th pilot counted inwards from the span
  // end. The left side starts once its fourteenth pilot has left the rule,
  // because a replaced pilot leaves only with its final value.
  complex_t                    recent      [PRED_PILOTS];
  complex_t                    shifted     [PRED_PILOTS];
  complex_t                    pilot_value [PRED_PILOTS];
  logic                        left_armed;
  logic     [PRED_PILOT_W-1:0] left_count;
  logic                        start_left;
  logic                        start_right;
  logic                        busy;
  logic                        right_side;
  logic     [  BANK_PTR_W-1:0] base;

  always_comb begin
    shifted[0] = entry_value;
    for (int n = 1; n < PRED_PILOTS; n++) begin
      shifted[n] = recent[n-1];
    end
  end

  assign start_left = entry_valid && entry_pilot && left_armed &&
                      left_count == PRED_PILOT_W'(PRED_PILOTS - 1);
  assign start_right = entry_valid && entry_right_first && entry_right_predict;

  always_ff @(posedge clk) begin
    if (entry_valid && entry_pilot) begin
      recent <= shifted;
    end
    if (start_left) begin
      for (int n = 0; n < PRED_PILOTS; n++) begin
        pilot_value[n] <= shifted[PRED_PILOTS-1-n];
      end
    end else if (start_right) begin
      pilot_value <= recent;
    end
    if ((entry_valid && entry_left_first) || start_right) begin
      base <= stored[BANK_PTR_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction sums
  // ---------------------------------------------------------------------------
  logic     [PRED_POINT_W-1:0] predict_point;
  logic     [PRED_PILOT_W-1:0] predict_pilot;
  logic                        predict_issue;
  logic                        predict_tail;
  logic                        fetch_valid;
  logic                        fetch_first;
  logic                        fetch_last;
  logic     [PRED_POINT_W-1:0] fetch_point;
  complex_t                    fetch_value;
  coef_t                       rom_coef;
  coef_t                       fetch_coef;
  logic                        product_valid;
  logic                        product_first;
  logic                        product_last;
  logic     [PRED_POINT_W-1:0] product_point;
  product_t                    product_i;
  product_t                    product_q;
  sum_t                        sum_i;
  sum_t                        sum_q;
  sum_t                        total_i;
  sum_t                        total_q;
  logic                        point_final;

  function automatic est_sample_t round_predict(input sum_t value);
    sum_t magnitude;
    magnitude = (value < 0) ? -value : value;
    magnitude = (magnitude + sum_t'(1 << (PRED_FRAC - 1))) >>> PRED_FRAC;
    if (value < 0) begin
      magnitude = -magnitude;
    end
    if (magnitude > sum_t'(131071)) begin
      round_predict = 18'sd131071;
    end else if (magnitude < -sum_t'(131072)) begin
      round_predict = -18'sd131072;
    end else begin
      round_predict = EST_W'(magnitude);
    end
  endfunction

  assign predict_issue = busy && !predict_tail;
  assign total_i = (product_first ? '0 : sum_i) + sum_t'(product_i);
  assign total_q = (product_first ? '0 : sum_q) + sum_t'(product_q);

  cpd_est_pred_rom u_pred_rom (
      .point(predict_point),
      .pilot(predict_pilot),
      .coef (rom_coef)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      busy          <= 1'b0;
      right_side    <= 1'b0;
      left_armed    <= 1'b0;
      left_count    <= '0;
      predict_point <= '0;
      predict_pilot <= '0;
      predict_tail  <= 1'b0;
      fetch_valid   <= 1'b0;
      product_valid <= 1'b0;
      hold          <= 1'b0;
      hold_count    <= '0;
      point_valid   <= 1'b0;
    end else begin
      fetch_valid   <= predict_issue;
      product_valid <= fetch_valid;
      point_valid   <= product_valid && product_last;

      // The side is released once its last point is in the bank
      if (point_valid && point_final) begin
        hold <= 1'b0;
      end

      // Left side armed by its first continued point
      if (entry_valid && entry_left_first) begin
        left_armed <= 1'b1;
        left_count <= '0;
        hold       <= 1'b1;
        hold_count <= stored;
      end else if (entry_valid && entry_pilot && left_armed) begin
        left_count <= left_count + 1'b1;
        if (start_left) begin
          left_armed <= 1'b0;
        end
      end else if (entry_valid && entry_right_first && left_armed) begin
        left_armed <= 1'b0;
        hold       <= 1'b0;
      end

      if (start_right) begin
        hold       <= 1'b1;
        hold_count <= stored;
      end

      if (start_left || start_right) begin
        busy          <= 1'b1;
        right_side    <= start_right;
        predict_point <= '0;
        predict_pilot <= '0;
        predict_tail  <= 1'b0;
      end else if (predict_issue) begin
        if (predict_pilot == PRED_PILOT_W'(PRED_PILOTS - 1)) begin
          predict_pilot <= '0;
          predict_point <= predict_point + 1'b1;
          predict_tail  <= (predict_point == PRED_POINT_W'(VIRTUAL_SIDE - 1));
        end else begin
          predict_pilot <= predict_pilot + 1'b1;
        end
      end

      if (product_valid && product_last && product_point == PRED_POINT_W'(VIRTUAL_SIDE - 1)) begin
        busy <= 1'b0;
      end
    end
  end

  // Coefficient and pilot fetch
  always_ff @(posedge clk) begin
    if (predict_issue) begin
      fetch_value <= pilot_value[predict_pilot];
      fetch_coef  <= rom_coef;
      fetch_first <= (predict_pilot == '0);
      fetch_last  <= (predict_pilot == PRED_PILOT_W'(PRED_PILOTS - 1));
      fetch_point <= predict_point;
    end
  end

  // Products and accumulation
  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      product_i     <= fetch_value.i * fetch_coef;
      product_q     <= fetch_value.q * fetch_coef;
      product_first <= fetch_first;
      product_last  <= fetch_last;
      product_point <= fetch_point;
    end
    if (product_valid) begin
      sum_i <= total_i;
      sum_q <= total_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank writes
  // ---------------------------------------------------------------------------
  // Point t lies t entries outwards from the pilot nearest the span end, so
  // the left side counts down from the last of its eight slots. Each point is
  // registered and written a clock after its last product, which keeps the
  // rounding off the bank's write path.
  always_ff @(posedge clk) begin
    if (product_valid && product_last) begin
      point_slot  <= right_side ? base + BANK_PTR_W'(product_point) :
                     base + BANK_PTR_W'(VIRTUAL_SIDE - 1) - BANK_PTR_W'(product_point);
      point_value <= '{i: round_predict(total_i), q: round_predict(total_q)};
      point_final <= (product_point == PRED_POINT_W'(VIRTUAL_SIDE - 1));
    end
  end

endmodule
