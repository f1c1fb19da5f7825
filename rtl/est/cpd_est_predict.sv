// =============================================================================
// cpd_est_predict.sv : span-end predictor of the virtual grid points
// =============================================================================

module cpd_est_predict
  import cpd_pkg::*;
  import cpd_est_pkg::*;
#(
    parameter int unsigned WRITE_LAT = ROT_LATENCY + 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        symbol_start,
    input  logic     [ GRID_STEP_W-1:0] step,
    // sequencer
    input  logic                        centre_active,
    input  logic                        predict_active,
    input  logic                        right_side,
    output logic                        centre_issue,
    output logic                        centre_done,
    output logic                        predict_done,
    // held pilots towards the centring rotator
    input  complex_t                    history       [PRED_PILOTS],
    input  pos_t                        newest_pos,
    input  pos_t                        first_pos,
    output complex_t                    centre_value,
    output pos_t                        centre_pos,
    input  complex_t                    centred,
    // predicted points
    input  logic     [PRED_POINT_W-1:0] read_point,
    output complex_t                    read_value
);

  localparam int unsigned PRODUCT_W = EST_W + COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + PRED_PILOT_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Centring of the held pilots
  // ---------------------------------------------------------------------------
  // The held pilots pass the centring rotator once more into a small buffer.
  // Pilot n of the predictor is the n-th pilot counted inwards from the span end.
  logic     [PRED_PILOT_W-1:0] centre_count;
  logic     [   WRITE_LAT-1:0] capture_valid;
  logic     [PRED_PILOT_W-1:0] capture_slot  [  WRITE_LAT];
  logic     [PRED_PILOT_W-1:0] captured;
  complex_t                    pilot_centred [PRED_PILOTS];

  assign centre_issue = centre_active && centre_count != PRED_PILOT_W'(PRED_PILOTS);
  assign centre_done  = centre_active && captured == PRED_PILOT_W'(PRED_PILOTS);

  always_comb begin
    if (right_side) begin
      centre_value = history[centre_count];
      centre_pos   = newest_pos - pos_t'(centre_count) * pos_t'(step);
    end else begin
      centre_value = history[PRED_PILOTS-1-int'(centre_count)];
      centre_pos   = first_pos + pos_t'(centre_count) * pos_t'(step);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start || !centre_active) begin
      centre_count <= '0;
      captured     <= '0;
    end else begin
      if (centre_issue) begin
        centre_count <= centre_count + 1'b1;
      end
      if (capture_valid[WRITE_LAT-1]) begin
        captured <= captured + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      capture_valid <= '0;
    end else begin
      capture_valid <= {capture_valid[WRITE_LAT-2:0], centre_issue};
    end
  end

  always_ff @(posedge clk) begin
    capture_slot[0] <= centre_count;
    for (int p = 1; p < WRITE_LAT; p++) begin
      capture_slot[p] <= capture_slot[p-1];
    end
    if (capture_valid[WRITE_LAT-1]) begin
      pilot_centred[capture_slot[WRITE_LAT-1]] <= centred;
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction sums
  // ---------------------------------------------------------------------------
  logic     [PRED_POINT_W-1:0] predict_point;
  logic     [PRED_PILOT_W-1:0] predict_pilot;
  logic                        predict_issue;
  logic                        predict_tail;
  logic     [PRED_POINT_W-1:0] rom_point;
  coef_t                       rom_coef;
  logic                        fetch_valid;
  logic                        fetch_first;
  logic                        fetch_last;
  logic     [PRED_POINT_W-1:0] fetch_point;
  complex_t                    fetch_value;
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
  complex_t                    predicted     [VIRTUAL_SIDE];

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

  // Points are built in write order, far to near on the left side
  assign predict_issue = predict_active && !predict_tail;
  assign rom_point = right_side ? predict_point : PRED_POINT_W'(VIRTUAL_SIDE - 1) - predict_point;
  assign predict_done = predict_active && predict_tail && !fetch_valid && !product_valid;
  assign total_i = (product_first ? '0 : sum_i) + sum_t'(product_i);
  assign total_q = (product_first ? '0 : sum_q) + sum_t'(product_q);

  cpd_est_pred_rom u_pred_rom (
      .point(rom_point),
      .pilot(predict_pilot),
      .coef (rom_coef)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start || !predict_active) begin
      predict_point <= '0;
      predict_pilot <= '0;
      predict_tail  <= 1'b0;
      fetch_valid   <= 1'b0;
      product_valid <= 1'b0;
    end else begin
      fetch_valid   <= predict_issue;
      product_valid <= fetch_valid;
      if (predict_issue) begin
        if (predict_pilot == PRED_PILOT_W'(PRED_PILOTS - 1)) begin
          predict_pilot <= '0;
          predict_point <= predict_point + 1'b1;
          predict_tail  <= (predict_point == PRED_POINT_W'(VIRTUAL_SIDE - 1));
        end else begin
          predict_pilot <= predict_pilot + 1'b1;
        end
      end
    end
  end

  // Coefficient and pilot fetch
  always_ff @(posedge clk) begin
    if (predict_issue) begin
      fetch_value <= pilot_centred[predict_pilot];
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
      if (product_last) begin
        predicted[product_point] <= '{i: round_predict(total_i), q: round_predict(total_q)};
      end
    end
  end

  assign read_value = predicted[read_point];

endmodule
