// =============================================================================
// cpd_loop_track.sv : carrier and clock loops, slips and corrections
// =============================================================================

module cpd_loop_track
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic                         manual,
    input logic                         loops_open,
    input logic                         bw6,
    input carrier_t                     window_start,
    input logic     [             15:0] lock_threshold,
    input logic     [SHIFT_FIELD_W-1:0] cl_kp_shift,
    input logic     [SHIFT_FIELD_W-1:0] cl_ki_shift,
    input logic     [SHIFT_FIELD_W-1:0] sl_kp_shift,
    input logic     [SHIFT_FIELD_W-1:0] sl_ki_shift,

    // Boundary reports
    input logic        boundary,
    input logic        bnd_framed,
    input seq_t        bnd_seq,
    input elem_index_t bnd_index,
    input elem_index_t bnd_next,
    input logic        bnd_gi128,
    input phase_t      bnd_frac,

    // Integer offset and symbol decisions
    input logic                        int_valid,
    input logic signed [INT_CFO_W-1:0] int_cfo,
    input logic                        rel_valid,
    input seq_t                        rel_seq,
    input logic                        rel_preamble,

    // Measurements of the last pass
    input logic      meas_valid,
    input seq_t      meas_seq,
    input phase_t    meas_cpe,
    input phase_t    meas_raw_cpe,
    input logic      meas_slope_valid,
    input phase_t    meas_slope,
    input phase_t    meas_frame_slope,
    input logic      meas_drift_valid,
    input phase_t    meas_drift,
    input woff_t     meas_woff,
    input coarse_a_t meas_coarse_a,
    input coarse_b_t meas_coarse_b,

    // Corrections
    output logic                     apply_valid,
    output elem_index_t              apply_index,
    output logic signed [ NCO_W-1:0] nco_word,
    output logic signed [STEP_W-1:0] step_corr,
    output logic signed [STEP_W-1:0] step_jump,
    output logic                     slip_valid,
    output logic                     slip_late,
    output logic [   SLIP_CNT_W-1:0] slip_count,

    // Window offset of the last slope update, the frame of the next pass
    output woff_t  frame_woff,
    output phase_t frame_phase,
    output logic   frame_load_ahead,
    output logic   frame_load,

    // Loop state
    output logic                       track_valid,
    output seq_t                       track_seq,
    output track_phase_t               track_phase,
    output track_timing_t              track_timing,
    output logic signed   [ NCO_W-1:0] status_cfo,
    output logic signed   [STEP_W-1:0] status_sco,
    output logic                       carrier_lock,
    output logic                       clock_lock,
    output logic                       pull_in_done,
    output logic                       post_missed,
    output logic                       post_stopped,
    output logic                       phase_in_bound
);

  typedef logic signed [THETA_W-1:0] theta_t;
  typedef logic signed [CL_ACC_W-1:0] cl_acc_t;
  typedef logic signed [RHO_W-1:0] rho_t;
  typedef logic signed [SL_ACC_W-1:0] sl_acc_t;
  typedef logic signed [CL_ACC_W+1:0] cl_sum_t;
  typedef logic signed [SL_ACC_W+ERROR_W:0] sl_sum_t;
  typedef logic signed [PHASE_W+CARRIER_LSB_W:0] frac_prod_t;

  localparam cl_sum_t CL_MAX = cl_sum_t'({1'b0, {(CL_ACC_W - 1) {1'b1}}});
  localparam cl_sum_t CL_MIN = -CL_MAX - 1;
  localparam sl_sum_t SL_MAX = sl_sum_t'({1'b0, {(SL_ACC_W - 1) {1'b1}}});
  localparam sl_sum_t SL_MIN = -SL_MAX - 1;
  localparam logic signed [THETA_W:0] THETA_MAX = (THETA_W + 1)'(2 ** (THETA_W - 1) - 1);
  localparam logic signed [THETA_W:0] THETA_MIN = -THETA_MAX - 1'sb1;

  // ---------------------------------------------------------------------------
  // Last framed report
  // ---------------------------------------------------------------------------
  logic        framed_seen;
  seq_t        last_seq;
  elem_index_t last_next;
  logic        last_gi128;
  logic        next_gi128;
  logic        frac_event;

  assign frac_event = boundary && bnd_framed && !framed_seen && !manual;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed_seen <= 1'b0;
    end else if (boundary && bnd_framed) begin
      framed_seen <= 1'b1;
    end
  end

  assign next_gi128 = (boundary && bnd_framed) ? bnd_gi128 : last_gi128;

  always_ff @(posedge clk) begin
    if (boundary && bnd_framed) begin
      last_seq   <= bnd_seq;
      last_next  <= bnd_next;
      last_gi128 <= bnd_gi128;
    end
  end

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------

  // An event names its boundary when it happens. The arithmetic runs later
  // and takes every event captured by then.
  logic rel_valid_last;
  logic int_valid_last;
  logic int_event;
  logic decision_event;
  logic int_found;
  logic decision_found;

  assign int_event      = int_valid && !int_valid_last && !manual;
  assign decision_event = rel_valid && !rel_valid_last && !manual;
  assign int_found      = framed_seen;
  assign decision_found = framed_seen && (last_seq == rel_seq + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_last <= 1'b0;
      int_valid_last <= 1'b0;
    end else begin
      rel_valid_last <= rel_valid;
      int_valid_last <= int_valid;
    end
  end

  logic                        wait_frac;
  logic                        wait_int;
  logic                        wait_decision;
  logic                        wait_target;
  elem_index_t                 wait_index;
  phase_t                      wait_frac_value;
  logic signed [INT_CFO_W-1:0] wait_int_value;
  seq_t                        wait_seq;
  logic                        wait_preamble;
  logic                        start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_frac     <= 1'b0;
      wait_int      <= 1'b0;
      wait_decision <= 1'b0;
      wait_target   <= 1'b0;
      post_missed   <= 1'b0;
      post_stopped  <= 1'b0;
    end else begin
      post_missed  <= (int_event && !int_found) || (decision_event && !decision_found);
      post_stopped <= decision_event && framed_seen && (last_seq == rel_seq);

      if (frac_event) begin
        wait_frac <= 1'b1;
      end else if (start) begin
        wait_frac <= 1'b0;
      end

      if (int_event) begin
        wait_int <= 1'b1;
      end else if (start) begin
        wait_int <= 1'b0;
      end

      if (decision_event) begin
        wait_decision <= 1'b1;
      end else if (start) begin
        wait_decision <= 1'b0;
      end

      if (frac_event || (int_event && int_found) || (decision_event && decision_found)) begin
        wait_target <= 1'b1;
      end else if (start) begin
        wait_target <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frac_event) begin
      wait_frac_value <= bnd_frac;
      wait_index      <= bnd_index;
    end
    if (int_event) begin
      wait_int_value <= int_cfo;
      if (int_found) begin
        wait_index <= last_next;
      end
    end
    if (decision_event) begin
      wait_seq      <= rel_seq;
      wait_preamble <= rel_preamble;
      if (decision_found) begin
        wait_index <= last_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  logic [TRACK_STAGES-1:0] stage;
  logic                    busy;

  assign busy = (stage != '0);
  assign start = !busy && !frac_event && !int_event && !decision_event
              && (wait_frac || wait_int || wait_decision);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[TRACK_STAGES-2:0], start};
    end
  end

  // Stage 1: snapshot
  logic                        run_frac;
  logic                        run_int;
  logic                        run_target;
  elem_index_t                 run_index;
  logic                        run_update;
  logic                        run_reference;
  logic                        run_slope;
  seq_t                        run_seq;
  phase_t                      run_cpe;
  phase_t                      run_raw_cpe;
  phase_t                      run_slope_value;
  phase_t                      run_frame_slope;
  logic                        run_drift_valid;
  phase_t                      run_drift;
  woff_t                       run_woff;
  phase_t                      run_frac_value;
  logic signed [INT_CFO_W-1:0] run_int_value;
  coarse_a_t                   run_coarse_a;
  coarse_b_t                   run_coarse_b;
  logic                        have_reference;
  logic                        closed;

  assign closed = !manual && !loops_open;

  always_ff @(posedge clk) begin
    if (start) begin
      run_frac <= wait_frac;
      run_int <= wait_int;
      run_target <= wait_target;
      run_index <= wait_index;
      run_update      <= wait_decision && !wait_preamble && closed && meas_valid
                      && (meas_seq == wait_seq);
      run_reference <= !have_reference;
      run_slope <= meas_slope_valid;
      run_seq <= wait_seq;
      run_cpe <= meas_cpe;
      run_raw_cpe <= meas_raw_cpe;
      run_slope_value <= meas_slope;
      run_frame_slope <= meas_frame_slope;
      run_drift_valid <= meas_drift_valid;
      run_drift <= meas_drift;
      run_woff <= meas_woff;
      run_frac_value <= wait_frac_value;
      run_int_value <= wait_int_value;
      run_coarse_a <= meas_coarse_a;
      run_coarse_b <= meas_coarse_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock loop
  // ---------------------------------------------------------------------------
  logic                              run_inside;
  logic signed [          RHO_W-1:0] rate;
  logic signed [        ERROR_W-1:0] window_error;
  logic                              clock_update;
  logic                              fast_clock_update;
  logic                              clock_hold;
  logic                              clock_wait;
  logic                              jump_update;
  logic                              settle_update;
  logic                              pull_in_update;
  logic signed [RHO_W+FAST_GAIN_W:0] fast_clock_term;
  logic                              step_taken;
  logic                              slip_request;
  logic                              slip_request_late;
  logic        [     SLIP_CNT_W-1:0] slip_request_count;
  logic                              step_request;
  logic signed [         STEP_W-1:0] jump_value;

  cpd_loop_clock u_clock (
      .clk               (clk),
      .rst_n             (rst_n),
      .closed            (closed),
      .bw6               (bw6),
      .next_gi128        (next_gi128),
      .clock_lock        (clock_lock),
      .start             (start),
      .run_update        (run_update),
      .run_reference     (run_reference),
      .run_slope         (run_slope),
      .run_seq           (run_seq),
      .run_cpe           (run_cpe),
      .run_raw_cpe       (run_raw_cpe),
      .run_slope_value   (run_slope_value),
      .run_frame_slope   (run_frame_slope),
      .run_drift_valid   (run_drift_valid),
      .run_drift         (run_drift),
      .run_woff          (run_woff),
      .run_coarse_a      (run_coarse_a),
      .run_coarse_b      (run_coarse_b),
      .have_reference    (have_reference),
      .run_inside        (run_inside),
      .rate              (rate),
      .window_error      (window_error),
      .clock_update      (clock_update),
      .fast_clock_update (fast_clock_update),
      .clock_hold        (clock_hold),
      .clock_wait        (clock_wait),
      .jump_update       (jump_update),
      .settle_update     (settle_update),
      .pull_in_update    (pull_in_update),
      .fast_clock_term   (fast_clock_term),
      .step_taken        (step_taken),
      .slip_request      (slip_request),
      .slip_request_late (slip_request_late),
      .slip_request_count(slip_request_count),
      .step_request      (step_request),
      .jump_value        (jump_value),
      .frame_woff        (frame_woff),
      .frame_phase       (frame_phase),
      .frame_load_ahead  (frame_load_ahead),
      .frame_load        (frame_load)
  );

  // ---------------------------------------------------------------------------
  // Carrier products
  // ---------------------------------------------------------------------------
  phase_t                          previous_cpe;
  seq_t                            previous_seq;
  phase_t                          expected_step;
  phase_t                          step_total;
  logic        [CARRIER_LSB_W-1:0] carrier_lsb;
  frac_prod_t                      frac_product;
  logic signed [        NCO_W-1:0] int_product;
  // Only the low bits of the centre carrier reach the expected step
  /* verilator lint_off UNUSEDSIGNAL */
  carrier_t                        centre;
  /* verilator lint_on UNUSEDSIGNAL */

  assign centre = window_start + carrier_t'(WINDOW_CENTRE);
  assign expected_step = last_gi128 ? phase_t'(0) - phase_t'({centre[6:0], 9'b0})
                                    : phase_t'(0) - phase_t'({centre[5:0], 10'b0});
  assign carrier_lsb = bw6 ? CARRIER_LSB_6M : CARRIER_LSB_8M;

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      step_total   <= phase_t'((run_seq - previous_seq) * expected_step);
      frac_product <= frac_prod_t'(run_frac_value) * frac_prod_t'($signed({1'b0, carrier_lsb}));
      int_product  <= NCO_W'(run_int_value) * NCO_W'($signed({1'b0, carrier_lsb}));
    end
  end

  // Stage 3: phase differences, offsets
  phase_t                  phase_step;
  logic signed [NCO_W-1:0] frac_word;
  logic signed [NCO_W-1:0] int_word;

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      phase_step <= run_cpe - previous_cpe - step_total;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac_word <= '0;
      int_word  <= '0;
    end else if (stage[1]) begin
      if (run_frac) begin
        frac_word <= -NCO_W'((frac_product + frac_prod_t'(2 ** 15)) >>> 16);
      end
      if (run_int) begin
        int_word <= -int_product;
      end
    end
  end

  // Stage 4: phase state
  theta_t                  theta;
  logic signed [THETA_W:0] theta_sum;

  assign theta_sum = (THETA_W + 1)'(theta) + (THETA_W + 1)'(phase_step);

  always_ff @(posedge clk) begin
    if (stage[2] && run_update && (!run_reference || run_inside)) begin
      previous_cpe <= run_cpe;
      previous_seq <= run_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier loop start and holds
  // ---------------------------------------------------------------------------
  localparam int unsigned START_GAIN_W = 15;

  typedef logic signed [PHASE_W+START_GAIN_W:0] start_product_t;

  logic                    run_adjust;
  logic                    carrier_single;
  logic                    carrier_started;
  logic                    settle_seen;
  seq_t                    start_seq;
  seq_t                    start_distance;
  logic                    carrier_held;
  logic                    start_hold;
  logic                    early_start;
  logic                    settled_start;
  logic                    carrier_start;
  logic                    carrier_free;
  logic                    step_small;
  logic                    carrier_restart;
  logic                    pull_in_mark;
  phase_t                  start_step;
  logic signed [PHASE_W:0] step_change;
  logic                    start_confirmed;
  logic                    carrier_run;
  logic                    carrier_zero;
  theta_t                  theta_next;
  logic [START_GAIN_W-1:0] start_gain;
  start_product_t          start_product;

  // The gain register follows last_gi128 at the same clock edge, and bw6 is
  // static, so the product takes the gain from a flop.
  always_ff @(posedge clk) begin
    unique case ({bw6, next_gi128})
      2'b00:   start_gain <= START_GAIN_W'(32264);
      2'b01:   start_gain <= START_GAIN_W'(32514);
      2'b10:   start_gain <= START_GAIN_W'(24198);
      default: start_gain <= START_GAIN_W'(24385);
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      carrier_single <= (run_seq - previous_seq) == seq_t'(1);
    end
  end

  assign run_adjust     = run_update && !run_reference;
  assign start_distance = run_seq - start_seq;
  assign carrier_held   = jump_update || step_taken;
  assign start_hold     = carrier_started && (start_distance != '0)
                       && (start_distance <= seq_t'(FAST_HOLD));
  assign early_start    = fast_clock_update && carrier_single && !carrier_started
                       && (rate <= rho_t'(EARLY_START_LIMIT))
                       && (rate >= -rho_t'(EARLY_START_LIMIT))
                       && (phase_step <= phase_t'(EARLY_START_LIMIT))
                       && (phase_step >= -phase_t'(EARLY_START_LIMIT));
  assign settled_start  = (settle_seen || settle_update) && !carrier_started && carrier_single
                       && !carrier_held;

  // Until the pull-in ends, a large step restarts the carrier loop instead of
  // entering the filter
  assign carrier_free    = carrier_started && !carrier_held && !start_hold;
  assign step_small      = (phase_step <= phase_t'(SETTLE_STEP))
                        && (phase_step >= -phase_t'(SETTLE_STEP));
  assign carrier_restart = carrier_free && !pull_in_done && carrier_single && !step_small;

  // The symbol after a start is still measured with the old word, so its step
  // repeats the one the start took when that was right
  assign step_change     = (PHASE_W + 1)'(phase_step) - (PHASE_W + 1)'(start_step);
  assign start_confirmed = carrier_started && !carrier_held && (start_distance == seq_t'(1))
                        && (step_change <= (PHASE_W + 1)'(SETTLE_STEP))
                        && (step_change >= -(PHASE_W + 1)'(SETTLE_STEP));
  assign pull_in_mark    = !pull_in_done && carrier_single && (settle_seen || settle_update)
                        && ((carrier_free && step_small) || start_confirmed);

  // Decided in stage 4, with the clock flags of stage 3 in place
  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      carrier_started <= 1'b0;
      settle_seen     <= 1'b0;
      pull_in_done    <= 1'b0;
      carrier_start   <= 1'b0;
      carrier_run     <= 1'b0;
      carrier_zero    <= 1'b0;
    end else if (stage[3]) begin
      carrier_start <= 1'b0;
      carrier_run   <= 1'b0;
      carrier_zero  <= run_update && run_reference && run_inside;
      if (run_update && run_reference && run_inside) begin
        carrier_started <= 1'b0;
        settle_seen     <= 1'b0;
        pull_in_done    <= 1'b0;
      end else if (run_adjust) begin
        if (settle_update) begin
          settle_seen <= 1'b1;
        end
        if (pull_in_mark) begin
          pull_in_done <= 1'b1;
        end
        if (early_start || settled_start || carrier_restart) begin
          carrier_start   <= 1'b1;
          carrier_started <= 1'b1;
        end else begin
          carrier_run <= carrier_free;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[3] && run_adjust && (early_start || settled_start || carrier_restart)) begin
      start_seq  <= run_seq;
      start_step <= phase_step;
    end
  end

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      start_product <= start_product_t'(phase_step)
                     * start_product_t'($signed({1'b0, start_gain}));
    end
  end

  always_comb begin
    theta_next = theta;
    if (carrier_start || carrier_zero) begin
      theta_next = '0;
    end else if (carrier_run) begin
      if (theta_sum > THETA_MAX) begin
        theta_next = theta_t'(THETA_MAX);
      end else if (theta_sum < THETA_MIN) begin
        theta_next = theta_t'(THETA_MIN);
      end else begin
        theta_next = theta_t'(theta_sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      theta <= '0;
    end else if (stage[4]) begin
      theta <= theta_next;
    end
  end

  // Stage 6: filter terms
  localparam int unsigned CLOCK_SUM_W = ERROR_W + SL_POSITION_LIFT + 1;

  typedef logic signed [CLOCK_SUM_W-1:0] clock_term_t;
  typedef logic signed [ERROR_W+SL_ERROR_LIFT-1:0] clock_error_t;

  cl_acc_t      theta_integral_lifted;
  cl_acc_t      theta_proportional_lifted;
  clock_term_t  clock_lifted;
  clock_term_t  rate_lifted;
  clock_error_t error_lifted;
  cl_acc_t      carrier_increment;
  cl_acc_t      carrier_proportional;
  clock_term_t  clock_increment;
  clock_error_t clock_proportional;

  assign theta_integral_lifted = CL_ACC_W'(theta_next) <<< CL_I_LIFT;
  assign theta_proportional_lifted = CL_ACC_W'(theta_next) <<< CL_P_LIFT;
  assign rate_lifted               = clock_term_t'(rate) <<< SL_RATE_LIFT;
  assign clock_lifted              = rate_lifted
                                   + (clock_term_t'(window_error) <<< SL_POSITION_LIFT);
  assign error_lifted = clock_error_t'(window_error) <<< SL_ERROR_LIFT;

  always_ff @(posedge clk) begin
    if (stage[4]) begin
      carrier_increment    <= carrier_start ? cl_acc_t'(start_product) >>> 4
                            : carrier_run ? theta_integral_lifted >>> cl_ki_shift
                            : cl_acc_t'(0);
      carrier_proportional <= theta_proportional_lifted >>> cl_kp_shift;
      clock_increment      <= (clock_hold || clock_wait || jump_update) ? clock_term_t'(0)
                            : (fast_clock_update || settle_update)
                            ? clock_term_t'(fast_clock_term) >>> FAST_CLOCK_FRAC
                            : pull_in_update ? rate_lifted >>> sl_ki_shift
                            : clock_lifted >>> sl_ki_shift;
      clock_proportional   <= pull_in_update ? clock_error_t'(0) : error_lifted >>> sl_kp_shift;
    end
  end

  // Stage 7: integrators
  cl_acc_t carrier_integral;
  sl_acc_t clock_integral;
  cl_sum_t carrier_sum;
  sl_sum_t clock_sum;

  assign carrier_sum = cl_sum_t'(carrier_integral) + cl_sum_t'(carrier_increment);
  assign clock_sum   = sl_sum_t'(clock_integral) + sl_sum_t'(clock_increment);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carrier_integral <= '0;
      clock_integral   <= '0;
    end else if (stage[5] && run_adjust) begin
      if (carrier_sum > CL_MAX) begin
        carrier_integral <= cl_acc_t'(CL_MAX);
      end else if (carrier_sum < CL_MIN) begin
        carrier_integral <= cl_acc_t'(CL_MIN);
      end else begin
        carrier_integral <= cl_acc_t'(carrier_sum);
      end
      if (clock_update) begin
        if (clock_sum > SL_MAX) begin
          clock_integral <= sl_acc_t'(SL_MAX);
        end else if (clock_sum < SL_MIN) begin
          clock_integral <= sl_acc_t'(SL_MIN);
        end else begin
          clock_integral <= sl_acc_t'(clock_sum);
        end
      end
    end
  end

  // Stage 8: loop outputs and lock
  cl_sum_t                 carrier_output;
  sl_sum_t                 clock_output;
  logic signed [NCO_W-1:0] loop_word;
  sl_acc_t                 loop_step;

  assign carrier_output = cl_sum_t'(carrier_integral) + cl_sum_t'(carrier_proportional);
  assign clock_output   = sl_sum_t'(clock_integral) + sl_sum_t'(clock_proportional);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_word <= '0;
      loop_step <= '0;
    end else if (stage[6] && run_adjust) begin
      if (carrier_start || carrier_run) begin
        if (carrier_output > CL_MAX) begin
          loop_word <= NCO_W'(CL_MAX >>> CL_FRAC);
        end else if (carrier_output < CL_MIN) begin
          loop_word <= NCO_W'(CL_MIN >>> CL_FRAC);
        end else begin
          loop_word <= NCO_W'(carrier_output >>> CL_FRAC);
        end
      end
      if (clock_update) begin
        if (clock_output > SL_MAX) begin
          loop_step <= sl_acc_t'(SL_MAX);
        end else if (clock_output < SL_MIN) begin
          loop_step <= sl_acc_t'(SL_MIN);
        end else begin
          loop_step <= sl_acc_t'(clock_output);
        end
      end
    end
  end

  // Lock flags
  logic                    judge;
  logic                    carrier_in;
  logic                    clock_in;
  // Magnitudes carry one more bit so that the most negative value stays large
  logic signed [THETA_W:0] theta_magnitude;
  logic signed [ERROR_W:0] error_magnitude;
  logic signed [  RHO_W:0] rate_magnitude;

  assign judge = stage[6] && run_adjust;
  assign theta_magnitude = (theta < 0) ? -(THETA_W + 1)'(theta) : (THETA_W + 1)'(theta);
  assign error_magnitude = (window_error < 0) ? -(ERROR_W + 1)'(window_error)
                                              : (ERROR_W + 1)'(window_error);
  assign rate_magnitude = (rate < 0) ? -(RHO_W + 1)'(rate) : (RHO_W + 1)'(rate);
  assign carrier_in = carrier_started
                   && (theta_magnitude <= (THETA_W + 1)'({1'b0, lock_threshold}));
  assign clock_in = clock_update && (error_magnitude <= (ERROR_W + 1)'(CLOCK_ERROR_BOUND))
                 && (rate_magnitude <= (RHO_W + 1)'(CLOCK_RATE_BOUND));

  cpd_loop_lock u_carrier_lock (
      .clk   (clk),
      .rst_n (rst_n),
      .judge (judge),
      .in_bounds(carrier_in),
      .locked(carrier_lock)
  );

  cpd_loop_lock u_clock_lock (
      .clk   (clk),
      .rst_n (rst_n),
      .judge (judge),
      .in_bounds(clock_in),
      .locked(clock_lock)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid    <= 1'b0;
      phase_in_bound <= 1'b1;
    end else begin
      track_valid <= judge;
      phase_in_bound <= !judge || !carrier_lock
                     || (theta_magnitude <= (THETA_W + 1)'({1'b0, lock_threshold, 1'b0}));
    end
  end

  always_ff @(posedge clk) begin
    if (stage[6] && run_adjust) begin
      track_seq    <= run_seq;
      track_phase  <= theta;
      track_timing <= window_error;
    end
  end

  // ---------------------------------------------------------------------------
  // Post
  // ---------------------------------------------------------------------------
  logic        posted;
  elem_index_t posted_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
      slip_valid  <= 1'b0;
    end else begin
      apply_valid <= stage[7] && run_target;
      slip_valid  <= stage[7] && slip_request;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_index <= '0;
      nco_word    <= '0;
      step_corr   <= '0;
      step_jump   <= '0;
    end else if (stage[7] && run_target) begin
      apply_index <= run_index;
      nco_word    <= frac_word + int_word + loop_word;
      step_corr   <= STEP_W'(loop_step);
      step_jump   <= step_request ? jump_value : STEP_W'(0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_late  <= 1'b0;
      slip_count <= SLIP_CNT_W'(1);
    end else if (stage[7] && slip_request) begin
      slip_late  <= slip_request_late;
      slip_count <= slip_request_count;
    end
  end

  // Status follows the post once its boundary is reported
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted     <= 1'b0;
      status_cfo <= '0;
      status_sco <= '0;
    end else begin
      if (apply_valid) begin
        posted <= 1'b1;
      end else if (boundary && bnd_framed && posted && (bnd_index == posted_index)) begin
        posted     <= 1'b0;
        status_cfo <= nco_word;
        status_sco <= step_corr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apply_valid) begin
      posted_index <= apply_index;
    end
  end

endmodule
