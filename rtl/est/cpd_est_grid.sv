// =============================================================================
// cpd_est_grid.sv : centred pilot grid with virtual points at segment ends
// =============================================================================

module cpd_est_grid
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        symbol_start,
    // pilot held near tuner 0 Hz and its replacement
    input  logic                        held_active,
    input  span_t                       held_span,
    output logic                        held_replaced,
    output logic                        held_paired,
    output complex_t                    held_raw,
    output complex_t                    held_fill,
    input  logic     [ GRID_STEP_W-1:0] step,
    input  logic                        two_d,
    input  logic     [       TAU_W-1:0] tau,
    input  logic     [FCLASS_SEL_W-1:0] fclass,
    // pilot events from the input pipeline
    input  logic                        event_valid,
    output logic                        event_ready,
    input  logic                        seg_start,
    input  logic                        edge_start,
    input  logic                        on_grid,
    input  logic                        continual,
    input  logic                        seg_end,
    input  logic                        edge_end,
    input  complex_t                    ls,
    input  span_t                       span,
    input  logic     [ GRID_STEP_W-1:0] grid_phase,
    input  grid_t                       grid,
    // bank towards the filter, read at the pointer given a clock earlier
    input  logic     [  BANK_PTR_W-1:0] read_ptr,
    output complex_t                    read_data,
    output logic                        read_standout,
    output level_t                      read_level,
    output logic     [BANK_COUNT_W-1:0] written,
    input  logic     [BANK_COUNT_W-1:0] released,
    output logic                        segment_valid,
    output segment_t                    segment,
    input  logic                        segment_pop,
    // segments that reach the span ends, for the noise residuals
    output logic                        head_live,
    output span_t                       head_stop,
    output logic                        tail_live,
    output span_t                       tail_start
);

  localparam int unsigned SIDE_W = 4;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned HOLD = SCREEN_HOLD;
  localparam int unsigned HOLD_PTR_W = $clog2(HOLD);
  localparam int unsigned SEG_CNT_W = $clog2(SEG_DEPTH + 1);
  localparam int unsigned TURN_W = POS_W + TAU_W + 1;
  localparam int unsigned EXT_W = PHASE_W + DIST_W + RECIP_FRAC - 4;
  localparam int unsigned WRITE_LAT = ROT_LATENCY + 2;
  localparam int unsigned RECIP_W = 19;
  localparam int unsigned PAIR_STEPS = SLOPE_PILOTS - 1;
  localparam int unsigned PAIR_STEP_W = $clog2(PAIR_STEPS + 1);
  localparam int unsigned SPACED_ISSUES = 3;
  localparam int unsigned ISSUE_SPACING = 5;
  localparam int unsigned SPACED_W = $clog2(SPACED_ISSUES + 1);
  localparam int unsigned SINCE_W = $clog2(ISSUE_SPACING + 1);
  localparam int unsigned SHORT_COPIES = 4;
  localparam int unsigned BANK_WORD_W = $bits(complex_t) + 1 + LEVEL_W;
  localparam int unsigned READ_COPIES = 8;
  localparam int unsigned READ_SLICE_W = (BANK_WORD_W + READ_COPIES - 1) / READ_COPIES;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [EXT_W-1:0] extension_t;

  typedef enum logic [3:0] {
    ST_IDLE     = 4'd0,
    ST_SCREEN_L = 4'd1,
    ST_PAIR_L   = 4'd2,
    ST_ANGLE_L  = 4'd3,
    ST_LEFT     = 4'd4,
    ST_REAL     = 4'd5,
    ST_SCREEN_R = 4'd6,
    ST_PAIR_R   = 4'd7,
    ST_ANGLE_R  = 4'd8,
    ST_RIGHT    = 4'd9
  } state_e;

  typedef struct packed {
    logic pilot;
    logic left_first;
    logic right_first;
    logic right_predict;
  } entry_tag_t;

  typedef struct packed {
    complex_t value;
    pos_t     pos;
  } anchor_t;

  // ---------------------------------------------------------------------------
  // Segment state
  // ---------------------------------------------------------------------------
  logic                   left_edge_valid;
  logic                   left_edge_anchor;
  anchor_t                left_edge;
  logic     [COUNT_W-1:0] pilots;
  logic                   left_done;
  complex_t               history           [HOLD];
  logic     [   HOLD-1:0] history_continual;
  pos_t                   newest_pos;

  anchor_t                plan_anchor_left;
  anchor_t                plan_anchor_right;

  // State as seen after this event's start and pilot
  logic                   edge_now_valid;
  logic                   edge_now_anchor;
  logic                   edge_end_anchor;
  logic                   single_held;
  anchor_t                edge_now;
  logic     [COUNT_W-1:0] pilots_before;
  logic     [COUNT_W-1:0] pilots_now;
  logic                   left_pending;
  complex_t               history_now       [HOLD];
  logic     [   HOLD-1:0] history_continual_now;
  pos_t                   newest_now;
  pair_t                  product_ii;
  pair_t                  product_qq;
  pair_t                  product_iq;
  pair_t                  product_qi;
  pair_t                  product_re;
  pair_t                  product_im;

  assign edge_now_valid = seg_start ? edge_start : left_edge_valid;

  // The held pilot carries the tuner DC and anchors no side
  assign edge_now_anchor = seg_start ? edge_start && !(held_active && span == held_span) :
                           left_edge_anchor;
  assign edge_end_anchor = edge_end && !(held_active && span == held_span);
  assign edge_now = seg_start ? '{value: ls, pos: pos_t'(span)} : left_edge;
  assign pilots_before = seg_start ? '0 : pilots;
  assign left_pending = seg_start || !left_done;
  assign pilots_now = (on_grid && pilots_before != '1) ? pilots_before + 1'b1 : pilots_before;
  assign newest_now = on_grid ? pos_t'(span) : newest_pos;
  // A lone grid pilot that is held, or at P = Dx continual, anchors no side
  assign single_held = pilots_now == COUNT_W'(1) &&
                       ((held_active && newest_now == pos_t'(held_span)) ||
                        (two_d && history_continual_now[0]));

  // Earlier pilot times the conjugate of the later one, for the pair sums of
  // the phase steps and, in a short segment, for its two anchors. The four
  // real products are registered and summed into the plan a clock later, from
  // one copy per pair sum of the short setup.
  logic                        short_setup;
  logic     [SHORT_COPIES-1:0] short_copy;
  complex_t                    step_early;
  complex_t                    step_late;

  always_ff @(posedge clk) begin
    product_ii <= pair_t'(step_early.i) * pair_t'(step_late.i);
    product_qq <= pair_t'(step_early.q) * pair_t'(step_late.q);
    product_iq <= pair_t'(step_early.i) * pair_t'(step_late.q);
    product_qi <= pair_t'(step_early.q) * pair_t'(step_late.i);
  end

  assign product_re = product_ii + product_qq;
  assign product_im = product_qi - product_iq;

  always_comb begin
    for (int p = 0; p < HOLD; p++) begin
      if (on_grid) begin
        history_now[p] = (p == 0) ? ls : history[p-1];
      end else begin
        history_now[p] = history[p];
      end
    end
  end

  assign history_continual_now = on_grid ? {history_continual[HOLD-2:0], continual} :
                                           history_continual;

  // ---------------------------------------------------------------------------
  // Plan of this event
  // ---------------------------------------------------------------------------
  logic                  plan_left_now;
  logic                  plan_short_now;
  logic                  predict_left_now;
  logic                  predict_right_now;
  logic                  predictor_on;
  logic    [COUNT_W-1:0] plan_real_now;
  pos_t                  first_pos;
  pos_t                  last_pos;
  grid_t                 first_grid;
  anchor_t               anchor_left;
  anchor_t               anchor_right;

  // Only class 0 at GI 1/64 predicts a span end without an edge pilot. The
  // look-ahead line cannot hold its pilots at GI 1/128. Whether the left side
  // has enough pilots is settled after the outlier rule. The left side waits
  // for the pilots of its screen.
  assign predictor_on = (step == GRID_STEP_W'(DX_1_64 * DY)) && (fclass == '0);
  assign plan_left_now = left_pending && ((on_grid && pilots_now == COUNT_W'(HOLD)) || seg_end);
  assign predict_left_now = plan_left_now && predictor_on && !edge_now_valid;
  assign predict_right_now = seg_end && predictor_on && !edge_end &&
                             pilots_now >= COUNT_W'(PRED_PILOTS);
  assign plan_short_now = plan_left_now && seg_end && pilots_now < COUNT_W'(2);
  assign plan_real_now = plan_left_now ? pilots_now : left_pending ? '0 : COUNT_W'(on_grid);
  assign first_pos     = (pilots_now != '0) ?
                         newest_now - pos_t'(pilots_now) * pos_t'(step) + pos_t'(step) :
                         pos_t'(span) - pos_t'(grid_phase) + pos_t'(step);
  assign first_grid = (pilots_now != '0) ? grid - grid_t'(pilots_now) + 1'b1 : grid + 1'b1;
  assign last_pos = pos_t'(span) - pos_t'(grid_phase);

  // With two or more grid pilots a held end pilot gives its anchor to the next
  // one once the screen has run
  always_comb begin
    if (edge_now_anchor) begin
      anchor_left = edge_now;
    end else if (pilots_now != '0 && !single_held) begin
      anchor_left = '{value: history_now[HOLD_PTR_W'(pilots_now-1'b1)], pos: first_pos};
    end else if (edge_end_anchor) begin
      anchor_left = '{value: ls, pos: pos_t'(span)};
    end else begin
      anchor_left = '{value: '0, pos: first_pos};
    end
    if (edge_end_anchor) begin
      anchor_right = '{value: ls, pos: pos_t'(span)};
    end else if (pilots_now != '0 && !single_held) begin
      anchor_right = '{value: history_now[0], pos: newest_now};
    end else if (edge_now_anchor) begin
      anchor_right = edge_now;
    end else begin
      anchor_right = '{value: '0, pos: last_pos};
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  state_e                          state;
  logic                            accept;
  logic                            plan_right;
  logic                            plan_predict_left;
  logic                            plan_predict_right;
  logic                            plan_edge_left;
  logic                            plan_edge_right;
  logic       [       COUNT_W-1:0] real_total;
  logic       [       COUNT_W-1:0] real_count;
  logic       [        SIDE_W-1:0] side_count;
  logic                            real_held;
  logic       [SCREEN_COUNT_W-1:0] held_count;
  logic       [SCREEN_COUNT_W-1:0] held_now;
  pos_t                            plan_first_pos;
  pos_t                            plan_last_pos;
  pair_t                           plan_left_re;
  pair_t                           plan_left_im;
  pair_t                           plan_right_re;
  pair_t                           plan_right_im;
  phase_t                          angle_left;
  phase_t                          angle_right;
  logic                            plan_short;
  logic                            short_wait;
  logic                            short_start;
  pos_t                            short_distance;
  extension_t                      slope_left;
  extension_t                      slope_right;
  logic                            divide_start;
  logic                            divide_done;
  extension_t                      divide_slope;
  logic                            angle_ready;
  logic       [  BANK_COUNT_W-1:0] issued;
  logic       [     SEG_CNT_W-1:0] segment_count;
  logic                            room;
  logic                            spacing_met;
  logic                            issue;
  logic                            cordic_start;
  logic                            cordic_done;
  phase_t                          cordic_angle;
  logic                            side_last;
  logic                            real_last;
  state_e                          after_real;
  logic                            screen_done;
  logic       [  SLOPE_PILOTS-1:0] screen_flag;
  complex_t   [  SLOPE_PILOTS-1:0] screen_value;
  logic                            pair_last;
  logic                            step_valid;
  logic                            product_left;
  logic                            product_right;
  logic                            screen_edge_flag;
  pos_t                            edge_distance;
  logic                            anchor_on_grid;
  logic       [  SLOPE_PILOTS-1:0] pair_held;
  logic                            left_paired;
  logic       [   PAIR_STEP_W-1:0] pair_count;
  complex_t                        slot_value         [SLOPE_PILOTS+1];

  assign event_ready = (state == ST_IDLE) && (segment_count < SEG_CNT_W'(SEG_DEPTH));
  assign accept = event_valid && event_ready;
  assign room = (issued - released) < BANK_COUNT_W'(BANK_DEPTH);
  assign issue = room && spacing_met &&
                 (state == ST_LEFT || state == ST_REAL || state == ST_RIGHT);
  assign angle_ready = plan_short ? divide_done : cordic_done;
  assign side_last = issue && side_count == SIDE_W'(VIRTUAL_SIDE - 1);
  assign real_last = issue && real_count == real_total - 1'b1;

  assign held_now = (pilots_now > COUNT_W'(HOLD)) ? SCREEN_COUNT_W'(HOLD) :
      SCREEN_COUNT_W'(pilots_now);

  // A short segment takes its right slope from its two anchors, unscreened
  assign after_real = !plan_right ? ST_IDLE : plan_short ? ST_ANGLE_R : ST_SCREEN_R;

  always_ff @(posedge clk) begin
    if (accept) begin
      plan_anchor_left <= anchor_left;
      plan_anchor_right <= anchor_right;
      plan_first_pos <= first_pos;
      plan_last_pos <= last_pos;
      history <= history_now;
      history_continual <= history_continual_now;
      newest_pos <= newest_now;
      left_edge <= edge_now;
      plan_edge_right <= edge_end_anchor;
      held_count <= held_now;
    end
    if (accept && plan_left_now) begin
      plan_edge_left <= edge_now_anchor;
    end

    // A flagged end pilot reads as its prediction in the anchor of its side. A
    // flagged edge pilot hands the anchor to the nearest grid pilot.
    if (screen_done && state == ST_SCREEN_L) begin
      if ((!plan_edge_left || edge_distance == '0) && screen_flag[0]) begin
        plan_anchor_left.value <= screen_value[0];
      end
      if (screen_edge_flag) begin
        plan_anchor_left.value <= slot_value[0];
        plan_anchor_left.pos   <= plan_first_pos;
      end
    end
    if (screen_done && state == ST_SCREEN_R) begin
      if ((!plan_edge_right || edge_distance == '0) && screen_flag[0]) begin
        plan_anchor_right.value <= screen_value[0];
      end
      if (screen_edge_flag) begin
        plan_anchor_right.value <= slot_value[0];
        plan_anchor_right.pos   <= plan_last_pos;
      end
    end
    if (screen_done) begin
      anchor_on_grid <= !(state == ST_SCREEN_R ? plan_edge_right : plan_edge_left) ||
                        screen_edge_flag;
    end

    // A held end pilot hands the anchor to the next pilot in, as screened. The
    // pair registers hold slot 1 in the second pair clock.
    if (state == ST_PAIR_L && pair_count == PAIR_STEP_W'(1) && anchor_on_grid && pair_held[0]) begin
      plan_anchor_left.value <= step_late;
      plan_anchor_left.pos   <= plan_first_pos + pos_t'(step);
    end
    if (state == ST_PAIR_R && pair_count == PAIR_STEP_W'(1) && anchor_on_grid && pair_held[0]) begin
      plan_anchor_right.value <= step_early;
      plan_anchor_right.pos   <= plan_last_pos - pos_t'(step);
    end

    if (screen_done) begin
      if (state == ST_SCREEN_L) begin
        plan_left_re <= '0;
        plan_left_im <= '0;
      end else begin
        plan_right_re <= '0;
        plan_right_im <= '0;
      end
    end else if (product_left) begin
      plan_left_re <= plan_left_re + product_re;
      plan_left_im <= plan_left_im + product_im;
    end else if (product_right) begin
      plan_right_re <= plan_right_re + product_re;
      plan_right_im <= plan_right_im - product_im;
    end
    if (short_copy[0]) begin
      plan_left_re <= product_re;
    end
    if (short_copy[1]) begin
      plan_left_im <= product_im;
    end
    if (short_copy[2]) begin
      plan_right_re <= product_re;
    end
    if (short_copy[3]) begin
      plan_right_im <= -product_im;
    end
    if (short_setup) begin
      short_distance <= plan_anchor_right.pos - plan_anchor_left.pos;
    end
    if (cordic_done && state == ST_ANGLE_L) begin
      angle_left <= cordic_angle;
    end
    if (cordic_done && state == ST_ANGLE_R) begin
      angle_right <= cordic_angle;
    end
    if (divide_done && state == ST_ANGLE_L) begin
      slope_left <= divide_slope;
    end
    if (divide_done && state == ST_ANGLE_R) begin
      slope_right <= divide_slope;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      state              <= ST_IDLE;
      plan_right         <= 1'b0;
      plan_predict_left  <= 1'b0;
      plan_predict_right <= 1'b0;
      plan_short         <= 1'b0;
      short_setup        <= 1'b0;
      short_wait         <= 1'b0;
      short_start        <= 1'b0;
      real_total         <= '0;
      real_count         <= '0;
      real_held          <= 1'b0;
      side_count         <= '0;
      issued             <= '0;
      pilots             <= '0;
      left_done          <= 1'b0;
      left_edge_valid    <= 1'b0;
      left_edge_anchor   <= 1'b0;
    end else begin
      short_setup <= accept && plan_short_now;
      short_wait  <= short_setup;
      short_start <= short_wait;
      if (accept && plan_left_now) begin
        plan_short <= plan_short_now;
      end
      if (accept) begin
        pilots             <= pilots_now;
        left_done          <= !left_pending || plan_left_now;
        left_edge_valid    <= edge_now_valid;
        left_edge_anchor   <= edge_now_anchor;
        plan_right         <= seg_end;
        plan_predict_left  <= predict_left_now;
        plan_predict_right <= predict_right_now;
        real_total         <= plan_real_now;
        real_count         <= '0;
        real_held          <= plan_left_now;
        side_count         <= '0;
        if (plan_left_now) begin
          state <= plan_short_now ? ST_ANGLE_L : ST_SCREEN_L;
        end else if (plan_real_now != '0) begin
          state <= ST_REAL;
        end else if (seg_end) begin
          state <= ST_SCREEN_R;
        end
      end
      unique case (state)
        ST_SCREEN_L: begin
          if (screen_done) begin
            state <= ST_PAIR_L;
          end
        end
        ST_PAIR_L: begin
          if (pair_last) begin
            state <= ST_ANGLE_L;
          end
        end
        ST_ANGLE_L: begin
          if (angle_ready) begin
            state <= ST_LEFT;
          end
        end
        ST_LEFT: begin
          if (issue) begin
            side_count <= side_count + 1'b1;
          end
          if (side_last) begin
            side_count <= '0;
            state      <= (real_total != '0) ? ST_REAL : after_real;
          end
        end
        ST_REAL: begin
          if (issue) begin
            real_count <= real_count + 1'b1;
          end
          if (real_last) begin
            state <= after_real;
          end
        end
        ST_SCREEN_R: begin
          if (screen_done) begin
            state <= ST_PAIR_R;
          end
        end
        ST_PAIR_R: begin
          if (pair_last) begin
            state <= ST_ANGLE_R;
          end
        end
        ST_ANGLE_R: begin
          if (angle_ready) begin
            state <= ST_RIGHT;
          end
        end
        ST_RIGHT: begin
          if (issue) begin
            side_count <= side_count + 1'b1;
          end
          if (side_last) begin
            side_count <= '0;
            state      <= ST_IDLE;
          end
        end
        default: ;
      endcase
      if (issue) begin
        issued <= issued + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < SHORT_COPIES; c++) begin : g_short
    logic copy;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || symbol_start) begin
        copy <= 1'b0;
      end else begin
        copy <= short_setup;
      end
    end

    assign short_copy[c] = copy;
  end

  // ---------------------------------------------------------------------------
  // Screen of the end pilots
  // ---------------------------------------------------------------------------
  logic                          screen_go;
  logic                          screen_running;
  logic                          screen_right;
  logic                          screen_edge_valid;
  logic     [SCREEN_PHASE_W-1:0] screen_edge_phase;
  complex_t                      screen_edge_value;
  complex_t [          HOLD-1:0] screen_pilots;
  logic     [  SLOPE_PILOTS-1:0] head_flag;

  assign screen_right = (state == ST_SCREEN_R);

  // Edge pilot of the side and its fine phase 96·d/P outside the nearest grid pilot
  assign edge_distance = screen_right ? plan_anchor_right.pos - plan_last_pos :
                         plan_first_pos - plan_anchor_left.pos;
  assign screen_edge_valid = (screen_right ? plan_edge_right : plan_edge_left) &&
                             edge_distance != '0;
  assign screen_edge_value = screen_right ? plan_anchor_right.value : plan_anchor_left.value;

  always_comb begin
    unique case (step)
      GRID_STEP_W'(DX_1_64):      screen_edge_phase = SCREEN_PHASE_W'(edge_distance << 3);
      GRID_STEP_W'(DX_1_128):     screen_edge_phase = SCREEN_PHASE_W'(edge_distance << 2);
      GRID_STEP_W'(DX_1_64 * DY): screen_edge_phase = SCREEN_PHASE_W'(edge_distance << 1);
      default:                    screen_edge_phase = SCREEN_PHASE_W'(edge_distance);
    endcase
  end
  assign screen_go = (state == ST_SCREEN_L || state == ST_SCREEN_R) && !screen_running;

  for (genvar p = 0; p < HOLD; p++) begin : g_screen_pilot
    assign screen_pilots[p] = history[p];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      screen_running <= 1'b0;
      head_flag      <= '0;
    end else begin
      if (screen_go) begin
        screen_running <= 1'b1;
      end else if (screen_done) begin
        screen_running <= 1'b0;
      end
      if (screen_done && state == ST_SCREEN_L) begin
        head_flag <= screen_flag;
      end else if (accept && plan_left_now) begin
        head_flag <= '0;
      end
    end
  end

  cpd_est_screen u_screen (
      .clk         (clk),
      .rst_n       (rst_n),
      .symbol_start(symbol_start),
      .start       (screen_go),
      .right       (screen_right),
      .held        (held_count),
      .pilots      (screen_pilots),
      .edge_valid  (screen_edge_valid),
      .edge_phase  (screen_edge_phase),
      .edge_value  (screen_edge_value),
      .done        (screen_done),
      .flag        (screen_flag),
      .value       (screen_value),
      .edge_flag   (screen_edge_flag)
  );

  // ---------------------------------------------------------------------------
  // Pair sums of the phase steps, over the screened end pilots
  // ---------------------------------------------------------------------------
  // Slot k is the pilot k places in from the segment end. The left pairs are
  // (k, k + 1), the right pairs (k + 1, k) in ascending span order.
  logic pair_free;

  assign pair_last = (pair_count == PAIR_STEP_W'(PAIR_STEPS));

  // Slots at the held cell and, at P = Dx, at continual pilots, settled during
  // the screen. A pair that holds such a pilot is left out of the sum.
  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOPE_PILOTS; k++) begin
      if (state == ST_SCREEN_L) begin
        pair_held[k] <= (held_active &&
                         plan_first_pos + pos_t'(k) * pos_t'(step) == pos_t'(held_span)) ||
                        (two_d &&
                         history_continual[HOLD_PTR_W'(held_count-SCREEN_COUNT_W'(k)-1'b1)]);
      end else if (state == ST_SCREEN_R) begin
        pair_held[k] <= (held_active &&
                         plan_last_pos - pos_t'(k) * pos_t'(step) == pos_t'(held_span)) ||
                        (two_d && history_continual[k]);
      end
    end
  end

  always_comb begin
    pair_free = 1'b1;
    for (int k = 0; k < PAIR_STEPS; k++) begin
      if (pair_count == PAIR_STEP_W'(k) && (pair_held[k] || pair_held[k+1])) begin
        pair_free = 1'b0;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < SLOPE_PILOTS; k++) begin
      if (screen_flag[k]) begin
        slot_value[k] = screen_value[k];
      end else if (state == ST_SCREEN_L || state == ST_PAIR_L) begin
        slot_value[k] = history[HOLD_PTR_W'(held_count-SCREEN_COUNT_W'(k)-1'b1)];
      end else begin
        slot_value[k] = history[k];
      end
    end
    slot_value[SLOPE_PILOTS] = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      pair_count <= '0;
      step_valid <= 1'b0;
      product_left <= 1'b0;
      product_right <= 1'b0;
    end else begin
      if (screen_done) begin
        pair_count <= '0;
      end else if ((state == ST_PAIR_L || state == ST_PAIR_R) && !pair_last) begin
        pair_count <= pair_count + 1'b1;
      end
      product_left <= step_valid && state == ST_PAIR_L;
      product_right <= step_valid && state == ST_PAIR_R;
      step_valid <= (state == ST_PAIR_L || state == ST_PAIR_R) && !pair_last && pair_free &&
                    (SCREEN_COUNT_W'(pair_count) + SCREEN_COUNT_W'(2)) <= held_count;
    end
  end

  // A short segment takes its two anchors as they are planned
  always_ff @(posedge clk) begin
    if (accept && plan_short_now) begin
      step_early <= anchor_left.value;
      step_late  <= anchor_right.value;
    end else if (state == ST_PAIR_L) begin
      step_early <= slot_value[pair_count];
      step_late  <= slot_value[pair_count+1'b1];
    end else begin
      step_early <= slot_value[pair_count+1'b1];
      step_late  <= slot_value[pair_count];
    end
  end

  // ---------------------------------------------------------------------------
  // Phase slope at the segment ends
  // ---------------------------------------------------------------------------
  // The last pair reaches the plan two clocks after the pair count ends
  logic angle_pending;
  logic angle_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      angle_pending <= 1'b0;
      angle_wait    <= 1'b0;
    end else begin
      angle_pending <= ((state == ST_PAIR_L || state == ST_PAIR_R) && pair_last) ||
                       (plan_short && after_real == ST_ANGLE_R &&
                        ((state == ST_REAL && real_last) ||
                         (state == ST_LEFT && side_last && real_total == '0)));
      angle_wait    <= angle_pending;
    end
  end

  assign cordic_start = angle_wait || short_start;

  cpd_est_cordic u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .x    (state == ST_ANGLE_L ? plan_left_re : plan_right_re),
      .y    (state == ST_ANGLE_L ? plan_left_im : plan_right_im),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  // Slope of a segment with fewer than two grid pilots
  assign divide_start = cordic_done && plan_short && (state == ST_ANGLE_L || state == ST_ANGLE_R);

  cpd_est_slope_div #(
      .SLOPE_W(EXT_W)
  ) u_slope_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (divide_start),
      .angle   (cordic_angle),
      .distance(short_distance),
      .done    (divide_done),
      .slope   (divide_slope)
  );

  // ---------------------------------------------------------------------------
  // Write operations
  // ---------------------------------------------------------------------------
  complex_t                op_value;
  pos_t                    op_pos;
  phase_t                  op_angle;
  logic       [DIST_W-1:0] op_distance;
  extension_t              op_slope;
  pos_t                    side_pos;

  always_comb begin
    op_angle    = '0;
    op_distance = '0;
    op_slope    = '0;
    side_pos    = '0;
    unique case (state)
      ST_LEFT: begin
        side_pos = plan_first_pos - pos_t'(VIRTUAL_SIDE - 32'(side_count)) * pos_t'(step);
        op_value = plan_anchor_left.value;
        op_pos = side_pos;
        op_angle = angle_left;
        op_slope = slope_left;
        op_distance = DIST_W'(plan_anchor_left.pos - side_pos);
      end
      ST_RIGHT: begin
        side_pos = plan_last_pos + pos_t'(32'(side_count) + 1) * pos_t'(step);
        op_value = plan_anchor_right.value;
        op_pos = side_pos;
        op_angle = angle_right;
        op_slope = slope_right;
        op_distance = DIST_W'(side_pos - plan_anchor_right.pos);
      end
      default: begin
        op_value = history[HOLD_PTR_W'(real_total-1'b1-real_count)];
        op_pos   = newest_pos - (pos_t'(real_total) - pos_t'(real_count) - 1'b1) * pos_t'(step);
      end
    endcase
  end

  logic       [RECIP_W-1:0] grid_recip;
  complex_t                 s1_value;
  pos_t                     s1_pos;
  extension_t               s1_slope;
  logic       [ DIST_W-1:0] s1_distance;

  // The step is set with the symbol start, long before the first entry issues,
  // so its reciprocal is taken from a register
  always_ff @(posedge clk) begin
    unique case (step)
      GRID_STEP_W'(DX_1_64):      grid_recip <= RECIP_W'(RECIP_12);
      GRID_STEP_W'(DX_1_128):     grid_recip <= RECIP_W'(RECIP_24);
      GRID_STEP_W'(DX_1_64 * DY): grid_recip <= RECIP_W'(RECIP_48);
      default:                    grid_recip <= RECIP_W'(RECIP_96);
    endcase
  end

  // Scale the angle by the grid reciprocal a clock early to keep one multiplier
  // ahead of the phase register. Both products wrap at EXT_W bits, so the
  // order of the factors does not change the extension.
  always_ff @(posedge clk) begin
    if (issue) begin
      s1_value <= op_value;
      s1_pos <= op_pos;
      s1_slope <= plan_short ? op_slope : EXT_W'($signed(op_angle)) * $signed({1'b0, grid_recip});
      s1_distance <= op_distance;
    end
  end

  // ---------------------------------------------------------------------------
  // Centring rotation exp(+j 2 pi tau m / 4096) at bin m = position - 1800,
  // plus the anchor's phase slope over its distance
  // ---------------------------------------------------------------------------
  logic       [       BIN_W-1:0] turn;
  phase_t                        extension;
  phase_t                        centre_phase;
  extension_t                    extension_wide;
  logic       [   WRITE_LAT-1:0] rot_valid;
  entry_tag_t                    rot_tag        [WRITE_LAT];
  logic       [   WRITE_LAT-1:0] rot_first;
  logic       [   WRITE_LAT-1:0] rot_screened;
  logic       [   WRITE_LAT-1:0] rot_held;
  logic       [   WRITE_LAT-1:0] rot_continual;
  logic                          entry_valid;
  complex_t                      entry_value;
  logic                          entry_standout;
  level_t                        entry_level;
  entry_tag_t                    entry_tag;
  complex_t                      centred;
  logic       [BANK_COUNT_W-1:0] stored;

  assign turn = BIN_W'(TURN_W'(s1_pos - pos_t'(SPAN_CENTRE)) * TURN_W'(tau));
  assign extension_wide = s1_slope * $signed({1'b0, s1_distance}) + EXT_W'(1 << (RECIP_FRAC - 1));
  assign extension = PHASE_W'(extension_wide >>> RECIP_FRAC);
  assign centre_phase = phase_t'({turn, 4'd0}) + extension;

  complex_t s2_value;
  phase_t   s2_phase;

  always_ff @(posedge clk) begin
    s2_value <= s1_value;
    s2_phase <= centre_phase;
  end

  cpd_est_rotator u_centre (
      .clk  (clk),
      .en   (1'b1),
      .in_i (s2_value.i),
      .in_q (s2_value.q),
      .phase(s2_phase),
      .out_i(centred.i),
      .out_q(centred.q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      rot_valid <= '0;
      stored    <= '0;
    end else begin
      rot_valid <= {rot_valid[WRITE_LAT-2:0], issue};
      if (entry_valid) begin
        stored <= stored + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot outliers, on the entries as formed
  // ---------------------------------------------------------------------------
  // Every side writes its continued virtual points first, so the rule sees
  // them also where the predictor later writes over them.
  entry_tag_t issue_tag;
  logic       issue_screened;

  // A held pilot flagged by the left screen is replaced without the rule's tests
  assign issue_screened = state == ST_REAL && real_held && real_count < COUNT_W'(SLOPE_PILOTS) &&
                          head_flag[real_count[2:0]];

  logic       issue_held;

  assign issue_held = state == ST_REAL && held_active && op_pos == pos_t'(held_span);

  // At P = Dx a continual pilot on the grid is replaced in every symbol
  logic       issue_continual;

  assign issue_continual = state == ST_REAL && two_d &&
                           history_continual[HOLD_PTR_W'(real_total-1'b1-real_count)];

  assign issue_tag = '{
          pilot: state == ST_REAL,
          left_first: state == ST_LEFT && side_count == '0 && plan_predict_left,
          right_first: state == ST_RIGHT && side_count == '0,
          right_predict: plan_predict_right
      };

  always_ff @(posedge clk) begin
    rot_first     <= {rot_first[WRITE_LAT-2:0], state == ST_LEFT && side_count == '0};
    rot_screened  <= {rot_screened[WRITE_LAT-2:0], issue_screened};
    rot_held      <= {rot_held[WRITE_LAT-2:0], issue_held};
    rot_continual <= {rot_continual[WRITE_LAT-2:0], issue_continual};
    rot_tag[0]    <= issue_tag;
    for (int p = 1; p < WRITE_LAT; p++) begin
      rot_tag[p] <= rot_tag[p-1];
    end
  end

  // Spacing after an entry replaced without the tests. Its replacement is
  // written back into the rule's history four clocks after the second entry
  // behind it, so each of the next three entries waits five clocks after the
  // one before it. The flags are taken from the pipeline registers to keep
  // the position compare of the held pilot off this path.
  logic                fixed_issued;
  logic [SPACED_W-1:0] spaced_left;
  logic [ SINCE_W-1:0] since_issue;

  assign fixed_issued = rot_valid[0] && rot_tag[0].pilot &&
                        (rot_held[0] || rot_screened[0] || rot_continual[0]);

  // The outlier rule registers its fill row select from the entry two clocks ahead
  localparam int unsigned AHEAD = WRITE_LAT - 3;

  logic ahead_fixed;

  assign ahead_fixed = rot_valid[AHEAD] && rot_tag[AHEAD].pilot &&
                       (rot_held[AHEAD] || rot_screened[AHEAD] || rot_continual[AHEAD]);
  assign spacing_met = (!fixed_issued && spaced_left == '0) ||
                       since_issue >= SINCE_W'(ISSUE_SPACING);

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      spaced_left <= '0;
      since_issue <= SINCE_W'(ISSUE_SPACING);
    end else begin
      if (fixed_issued) begin
        spaced_left <= issue ? SPACED_W'(SPACED_ISSUES - 1) : SPACED_W'(SPACED_ISSUES);
      end else if (issue && spaced_left != '0) begin
        spaced_left <= spaced_left - 1'b1;
      end
      if (issue) begin
        since_issue <= SINCE_W'(1);
      end else if (since_issue != SINCE_W'(ISSUE_SPACING)) begin
        since_issue <= since_issue + 1'b1;
      end
    end
  end

  cpd_est_outlier #(
      .TAG_W($bits(entry_tag_t))
  ) u_outlier (
      .clk             (clk),
      .rst_n           (rst_n),
      .symbol_start    (symbol_start),
      .fclass          (fclass),
      .in_valid        (rot_valid[WRITE_LAT-1]),
      .in_value        (centred),
      .in_pilot        (rot_tag[WRITE_LAT-1].pilot),
      .in_segment_first(rot_first[WRITE_LAT-1]),
      .in_screened     (rot_screened[WRITE_LAT-1]),
      .in_force        (rot_held[WRITE_LAT-1]),
      .in_continual    (rot_continual[WRITE_LAT-1]),
      .in_tag          (rot_tag[WRITE_LAT-1]),
      .ahead_valid     (rot_valid[AHEAD]),
      .ahead_fixed     (ahead_fixed),
      .out_valid       (entry_valid),
      .out_value       (entry_value),
      .out_standout    (entry_standout),
      .out_level       (entry_level),
      .out_tag         (entry_tag),
      .forced_valid    (held_replaced),
      .forced_raw      (held_raw),
      .forced_fill     (held_fill)
  );

  // Whether the slopes of the current segment are measured, for the report
  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      left_paired <= 1'b0;
      held_paired <= 1'b0;
    end else begin
      if (accept && plan_left_now) begin
        left_paired <= 1'b0;
      end else if (step_valid && state == ST_PAIR_L) begin
        left_paired <= 1'b1;
      end else if (short_setup && plan_anchor_right.pos != plan_anchor_left.pos) begin
        left_paired <= 1'b1;
      end
      if (issue_held && issue) begin
        held_paired <= left_paired;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Span-end predictor
  // ---------------------------------------------------------------------------
  logic                        hold;
  logic     [BANK_COUNT_W-1:0] hold_count;
  logic                        point_valid;
  logic     [  BANK_PTR_W-1:0] point_slot;
  complex_t                    point_value;

  cpd_est_predict u_predict (
      .clk                (clk),
      .rst_n              (rst_n),
      .symbol_start       (symbol_start),
      .entry_valid        (entry_valid),
      .entry_value        (entry_value),
      .entry_pilot        (entry_tag.pilot),
      .entry_left_first   (entry_tag.left_first),
      .entry_right_first  (entry_tag.right_first),
      .entry_right_predict(entry_tag.right_predict),
      .stored             (stored),
      .hold               (hold),
      .hold_count         (hold_count),
      .point_valid        (point_valid),
      .point_slot         (point_slot),
      .point_value        (point_value)
  );

  // The filter reads no entry of a predicted side before its points are in
  assign written = hold ? hold_count : stored;

  // ---------------------------------------------------------------------------
  // Segment records
  // ---------------------------------------------------------------------------
  segment_t new_segment;

  assign new_segment = '{base: issued, first_grid: first_grid};

  cpd_est_fifo #(
      .DEPTH(SEG_DEPTH),
      .WIDTH($bits(segment_t))
  ) u_segments (
      .clk      (clk),
      .rst_n    (rst_n && !symbol_start),
      .push     (accept && plan_left_now),
      .push_data(new_segment),
      .pop      (segment_pop),
      .pop_data (segment),
      .count    (segment_count)
  );

  assign segment_valid = (segment_count != '0);

  // ---------------------------------------------------------------------------
  // Segments at the span ends
  // ---------------------------------------------------------------------------
  // A pilot is issued to the filter only after the writer has taken its event
  // and, near a span end, the virtual points past it, so these flags are
  // settled for every pilot they concern.
  localparam int unsigned LAST_SPAN = SPAN_CELLS - 1;

  logic  head_running;
  span_t segment_first;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      head_live     <= 1'b0;
      head_running  <= 1'b0;
      head_stop     <= '0;
      tail_live     <= 1'b0;
      tail_start    <= '0;
      segment_first <= '0;
    end else if (accept) begin
      if (seg_start) begin
        segment_first <= span;
      end
      if (seg_start && span == '0) begin
        head_live    <= 1'b1;
        head_running <= !seg_end;
        head_stop    <= seg_end ? span : span_t'(LAST_SPAN);
      end else if (seg_end && head_running) begin
        head_running <= 1'b0;
        head_stop    <= span;
      end
      if (seg_end && span == span_t'(LAST_SPAN)) begin
        tail_live  <= 1'b1;
        tail_start <= seg_start ? span : segment_first;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank
  // ---------------------------------------------------------------------------
  complex_t bank         [BANK_DEPTH];
  logic     bank_standout[BANK_DEPTH];
  level_t   bank_level   [BANK_DEPTH];

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      bank[stored[BANK_PTR_W-1:0]]          <= entry_value;
      bank_standout[stored[BANK_PTR_W-1:0]] <= entry_standout;
      bank_level[stored[BANK_PTR_W-1:0]]    <= entry_level;
    end
    if (point_valid) begin
      bank[point_slot] <= point_value;
    end
  end

  // The read pointer is registered in one copy per slice of the entry, so no
  // pointer bit steers more than a slice of the 64-entry read mux
  logic [BANK_WORD_W-1:0] bank_word[BANK_DEPTH];
  logic [BANK_WORD_W-1:0] read_word;

  for (genvar e = 0; e < BANK_DEPTH; e++) begin : g_bank_word
    assign bank_word[e] = {bank[e], bank_standout[e], bank_level[e]};
  end

  for (genvar c = 0; c < READ_COPIES; c++) begin : g_read
    localparam int unsigned LOW = c * READ_SLICE_W;
    localparam int unsigned WIDTH = (LOW + READ_SLICE_W > BANK_WORD_W) ? BANK_WORD_W - LOW :
        READ_SLICE_W;

    logic [BANK_PTR_W-1:0] pointer;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || symbol_start) begin
        pointer <= '0;
      end else begin
        pointer <= read_ptr;
      end
    end

    assign read_word[LOW+:WIDTH] = bank_word[pointer][LOW+:WIDTH];
  end

  assign {read_data, read_standout, read_level} = read_word;

endmodule
