// =============================================================================
// cpd_est_back.sv : polyphase frequency interpolation and output stage
// =============================================================================

module cpd_est_back
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // symbol settings
    input  logic                              symbol_start,
    input  logic                              preamble,
    input  logic          [  GRID_STEP_W-1:0] step,
    input  logic          [  GRID_STEP_W-1:0] first_phase,
    input  logic                              two_d,
    input  logic          [  GRID_STEP_W-1:0] comb_step,
    input  logic          [  GRID_STEP_W-1:0] comb_phase,
    input  logic          [  GRID_STEP_W-1:0] dx,
    input  logic          [ FCLASS_SEL_W-1:0] fclass,
    input  logic          [        TAU_W-1:0] tau,
    input  sym_desc_t                         desc,
    // look-ahead line
    input  logic                              head_valid,
    input  line_t                             head,
    output logic                              pop,
    // grid bank, read at the pointer given a clock earlier
    output logic          [   BANK_PTR_W-1:0] read_ptr,
    input  complex_t                          read_data,
    input  logic                              read_standout,
    input  level_t                            read_level,
    input  logic          [ BANK_COUNT_W-1:0] written,
    output logic          [ BANK_COUNT_W-1:0] released,
    input  logic                              segment_valid,
    input  segment_t                          segment,
    output logic                              segment_pop,
    input  logic                              head_live,
    input  span_t                             head_stop,
    input  logic                              tail_live,
    input  span_t                             tail_start,
    // noise variance
    output logic                              noise_read,
    output logic          [      GROUP_W-1:0] noise_group,
    input  logic          [      NOISE_W-1:0] noise_value,
    input  logic                              noise_busy,
    output logic                              residual_valid,
    output logic                              residual_skip,
    output logic                              residual_cp,
    output logic                              residual_replaced,
    output logic                              residual_measured,
    output logic          [      NOISE_W-1:0] residual,
    input  logic                              reference_valid,
    input  logic          [      NOISE_W-1:0] reference,
    output logic                              residual_pending,
    // grid export
    output logic                              export_write,
    output logic          [EXPORT_ADDR_W-1:0] export_index,
    output fft_sample_t                       export_i,
    output fft_sample_t                       export_q,
    output logic                              export_done,
    // estimates
           cpd_est_if.src                     out,
    // data cell on the held carrier, erased or corrected by the last DC report
    input  logic                              erase,
    input  logic                              correct,
    input  fft_sample_t                       correct_i,
    input  fft_sample_t                       correct_q,
    input  span_t                             erase_span,
    input  logic                              erase_other,
    input  span_t                             erase_other_span,
    // data cells near tuner 0 Hz
    input  logic                              erase_zone,
    input  span_t                             erase_zone_first,
    input  span_t                             erase_zone_last
);

  localparam int unsigned PIPE_STAGES = 5 + ROT_LATENCY;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FILL_W = $clog2(FILTER_TAPS + 1);
  localparam int unsigned TAP_INDEX_W = $clog2(FILTER_TAPS);
  localparam int unsigned PRODUCT_W = EST_W + COEF_W;
  localparam int unsigned QUAD_W = PRODUCT_W + 2;
  localparam int unsigned SUM_W = PRODUCT_W + 4;
  localparam int unsigned TURN_W = SPAN_W + TAU_W + 2;
  localparam int unsigned NVAR_MSB_W = $clog2(NOISE_W);
  localparam int unsigned HALF_PHASES = FILTER_PHASES / 2;
  localparam int unsigned LS_PRODUCT_W = FFT_W + 17;
  localparam int unsigned PENDING_W = 3;
  localparam int unsigned MAGNITUDE_W = COEF_W;
  localparam int unsigned SQUARE_W = 2 * MAGNITUDE_W;
  localparam int unsigned SPREAD_PRODUCT_W = SQUARE_W + LEVEL_FRAC + 1;
  localparam int unsigned SPREAD_WIDE_W = SPREAD_PRODUCT_W + (1 << LEVEL_MSB_W);
  localparam int unsigned SPREAD_SHIFT = 32;
  localparam int unsigned CENTRE_TAP = 7;
  localparam int unsigned SPREAD_HIGH_W = SPREAD_WIDE_W - SPREAD_SHIFT;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [QUAD_W-1:0] quad_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LS_PRODUCT_W-1:0] ls_product_t;

  typedef struct packed {
    fft_sample_t           i;
    fft_sample_t           q;
    cell_class_e           cls;
    span_t                 span;
    logic                  zero;
    logic [NVAR_W-1:0]     nvar;
    logic [NVAR_EXP_W-1:0] nvar_exp;
    residual_e             kind;
    logic                  standout;
    logic                  touched;
    logic [1:0]            comb;
    diff_t                 ref_i;
    diff_t                 ref_q;
  } side_t;

  typedef struct packed {
    fft_sample_t           i;
    fft_sample_t           q;
    est_sample_t           h_i;
    est_sample_t           h_q;
    logic [NVAR_W-1:0]     nvar;
    logic [NVAR_EXP_W-1:0] nvar_exp;
    cell_class_e           cls;
    span_t                 span;
    logic                  first;
    logic                  last;
  } result_t;

  // Mean of an estimate and a pilot value, rounded half away from zero
  function automatic est_sample_t pilot_mean(input est_sample_t estimate, input diff_t pilot);
    logic signed [DIFF_W:0] total;
    logic signed [DIFF_W:0] magnitude;
    total      = (DIFF_W + 1)'(estimate) + (DIFF_W + 1)'(pilot);
    magnitude  = (total < 0) ? -total : total;
    magnitude  = (magnitude + 1'b1) >>> 1;
    pilot_mean = est_sample_t'((total < 0) ? -magnitude : magnitude);
  endfunction

  function automatic est_sample_t round_filter(input sum_t value);
    sum_t magnitude;
    sum_t scaled;
    magnitude = (value < 0) ? -value : value;
    scaled    = (magnitude + sum_t'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC;
    if (value < 0) begin
      scaled = -scaled;
    end
    if (scaled > sum_t'(131071)) begin
      round_filter = 18'sd131071;
    end else if (scaled < -sum_t'(131072)) begin
      round_filter = -18'sd131072;
    end else begin
      round_filter = EST_W'(scaled);
    end
  endfunction

  function automatic logic [NVAR_MSB_W-1:0] leading_one(input logic [NOISE_W-1:0] value);
    leading_one = '0;
    for (int b = 0; b < NOISE_W; b++) begin
      if (value[b]) begin
        leading_one = NVAR_MSB_W'(b);
      end
    end
  endfunction

  function automatic logic [MAGNITUDE_W-1:0] larger_magnitude(input logic [MAGNITUDE_W-1:0] a,
                                                              input logic [MAGNITUDE_W-1:0] b);
    larger_magnitude = (a > b) ? a : b;
  endfunction

  function automatic level_t larger_level(input level_t a, input level_t b);
    larger_level = (a > b) ? a : b;
  endfunction

  // Pilot least-squares value sgn * rnd_17(56174 * y), rounded half away from zero
  function automatic diff_t least_squares(input fft_sample_t value, input logic negate);
    ls_product_t product;
    ls_product_t magnitude;
    product = ls_product_t'(value) * ls_product_t'(LS_SCALE);
    magnitude = (product < 0) ? -product : product;
    magnitude = (magnitude + ls_product_t'(1 << (LS_FRAC - 1))) >>> LS_FRAC;
    least_squares = diff_t'(((product < 0) != negate) ? -magnitude : magnitude);
  endfunction

  // ---------------------------------------------------------------------------
  // Head cell position
  // ---------------------------------------------------------------------------
  logic  [GRID_STEP_W-1:0] last_phase;
  grid_t                   last_grid;
  logic  [GROUP_POS_W-1:0] last_group_pos;
  logic  [    GROUP_W-1:0] last_group;
  logic  [GRID_STEP_W-1:0] head_phase;
  grid_t                   head_grid;
  logic  [GROUP_POS_W-1:0] head_group_pos;
  logic  [    GROUP_W-1:0] head_group;
  logic  [GRID_STEP_W-1:0] last_comb_phase;
  grid_t                   last_comb_grid;
  logic  [GRID_STEP_W-1:0] head_comb_phase;
  grid_t                   head_comb_grid;
  logic  [            1:0] head_comb;

  always_comb begin
    if (head.span == '0) begin
      head_comb_phase = comb_phase;
      head_comb_grid  = '0;
    end else begin
      head_comb_phase = (last_comb_phase == comb_step - 1'b1) ? '0 : last_comb_phase + 1'b1;
      head_comb_grid = (last_comb_phase == comb_step - 1'b1) ? last_comb_grid + 1'b1 :
                       last_comb_grid;
    end
  end

  // Comb offset j of a grid point on the Dx grid
  always_comb begin
    if (head_comb_phase >= 3 * dx) begin
      head_comb = 2'd3;
    end else if (head_comb_phase >= 2 * dx) begin
      head_comb = 2'd2;
    end else if (head_comb_phase >= dx) begin
      head_comb = 2'd1;
    end else begin
      head_comb = 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_comb_phase <= '0;
      last_comb_grid  <= '0;
    end else if (pop) begin
      last_comb_phase <= head_comb_phase;
      last_comb_grid  <= head_comb_grid;
    end
  end

  always_comb begin
    if (head.span == '0) begin
      head_phase     = first_phase;
      head_grid      = '0;
      head_group_pos = '0;
      head_group     = '0;
    end else begin
      head_phase = (last_phase == step - 1'b1) ? '0 : last_phase + 1'b1;
      head_grid = (last_phase == step - 1'b1) ? last_grid + 1'b1 : last_grid;
      head_group_pos = (last_group_pos == GROUP_POS_W'(NOISE_GROUP - 1)) ? '0 :
                       last_group_pos + 1'b1;
      head_group     = (last_group_pos == GROUP_POS_W'(NOISE_GROUP - 1)) ? last_group + 1'b1 :
                       last_group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_phase     <= '0;
      last_grid      <= '0;
      last_group_pos <= '0;
      last_group     <= '0;
    end else if (pop) begin
      last_phase     <= head_phase;
      last_grid      <= head_grid;
      last_group_pos <= head_group_pos;
      last_group     <= head_group;
    end
  end

  assign noise_group = head_group;

  // ---------------------------------------------------------------------------
  // Pilot kinds and the group start rule
  // ---------------------------------------------------------------------------
  // A grid pilot is issued twice: the first pass only feeds the near
  // leave-one-out row to the noise path, the second is the cell itself. The
  // first cell of a group waits until every residual before it is applied, so
  // the global average it reads is defined by span alone. At P = Dx a
  // continual pilot on the grid is a continual-pilot cell, because its entry
  // is replaced.
  logic                 continual_live;
  logic                 grid_cell;
  logic                 cp_cell;
  logic                 group_start;
  logic                 near_done;
  logic                 noise_hold;
  logic                 issue_any;
  logic                 near_pass;
  logic [PENDING_W-1:0] pending;

  assign continual_live = head_valid && !preamble && head.live && head.cls == CLS_CP;
  assign grid_cell = head_valid && !preamble && head.live && head_phase == '0 &&
                     !(two_d && head.cls == CLS_CP);
  assign cp_cell = continual_live && (head_phase != '0 || two_d);
  assign group_start = head_valid && !preamble && head_group_pos == '0;
  assign noise_hold = group_start && (pending != '0 || noise_busy);
  assign residual_pending = (pending != '0);

  // ---------------------------------------------------------------------------
  // Window over the segment's grid sequence
  // ---------------------------------------------------------------------------
  complex_t                    window       [FILTER_TAPS];
  complex_t                    export_tap;
  logic     [      FILL_W-1:0] fill;
  logic                        in_segment;
  segment_t                    current;
  logic     [BANK_COUNT_W-1:0] window_start;
  logic     [BANK_COUNT_W-1:0] head_start;
  logic     [BANK_COUNT_W-1:0] fetch;
  logic     [BANK_COUNT_W-1:0] fetch_next;
  logic                        fetch_ready;
  logic                        window_full;
  logic                        shift;
  logic                        credit;
  logic                        issue;
  logic                        enter;
  logic                        leave;
  logic                        load;
  logic                        bypass;

  grid_t                       head_offset;
  grid_t                       enter_offset;

  assign head_offset = head_grid - current.first_grid + 1'b1;
  assign enter_offset = head_grid - segment.first_grid + 1'b1;
  assign head_start = BANK_COUNT_W'(head_offset);
  assign window_full = (fill == FILL_W'(FILTER_TAPS));
  assign fetch_ready = (written - fetch) <= BANK_COUNT_W'(BANK_DEPTH) && written != fetch;
  assign read_ptr = fetch_next[BANK_PTR_W-1:0];

  assign bypass = head_valid && (preamble || !head.live);
  assign enter = head_valid && !bypass && !in_segment && segment_valid;
  assign leave = head_valid && !preamble && !head.live && in_segment;
  assign load = head_valid && !bypass && in_segment && !window_full && fetch_ready;
  assign shift  = head_valid && !bypass && in_segment && window_full &&
                  head_start != window_start && fetch_ready;
  assign issue_any = credit && !noise_hold &&
                     (bypass || (head_valid && in_segment && window_full &&
                                 (head_start == window_start || fetch_ready)));
  assign near_pass = issue_any && grid_cell && !near_done;
  assign issue = issue_any && !near_pass;
  assign pop = issue;
  assign noise_read = issue_any && group_start && !near_done;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      near_done <= 1'b0;
    end else if (near_pass) begin
      near_done <= 1'b1;
    end else if (issue) begin
      near_done <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= pending + PENDING_W'(issue && (grid_cell || cp_cell)) - PENDING_W'(residual_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Grid export, the centre tap of each grid pilot of the symbol's own comb
  // ---------------------------------------------------------------------------
  logic export_cell;

  assign export_cell = (grid_cell || (cp_cell && head_phase == '0)) && head_comb_phase == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      export_write <= 1'b0;
      export_done  <= 1'b0;
    end else begin
      export_write <= issue && export_cell;
      export_done  <= issue && !preamble && head.span == span_t'(SPAN_CELLS - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (issue && export_cell) begin
      export_index <= EXPORT_ADDR_W'(head_comb_grid);
      export_i     <= export_tap.i;
      export_q     <= export_tap.q;
    end
  end

  assign segment_pop = enter;

  // An exported cell is never bypassed, so only the shift is applied here
  assign export_tap  = shift ? window[8] : window[7];

  // The stored taps take a shift one clock after it is decided, from one flag
  // register per tap, so the late shift decision never steers the 576 window
  // registers itself. The window seen by the filter is the stored taps with
  // any pending shift applied.
  complex_t window_stored[FILTER_TAPS];
  complex_t window_tail;
  logic     window_behind[FILTER_TAPS];

  always_ff @(posedge clk) begin
    window_tail <= read_data;
  end

  // Outlier marks of the window entries and their levels, moved with the taps
  logic   standout_window [FILTER_TAPS];
  logic   standout_stored [FILTER_TAPS];
  logic   standout_tail;
  logic   centre_standout;
  level_t level_window    [FILTER_TAPS];
  level_t level_stored    [FILTER_TAPS];
  level_t level_tail;

  always_ff @(posedge clk) begin
    standout_tail <= read_standout;
    level_tail    <= read_level;
  end

  assign centre_standout = shift ? standout_window[8] : standout_window[7];

  for (genvar t = 0; t < FILTER_TAPS; t++) begin : g_window
    logic behind;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        behind <= 1'b0;
      end else begin
        behind <= shift && issue;
      end
    end

    assign window_behind[t] = behind;

    if (t == FILTER_TAPS - 1) begin : g_last
      assign window[t] = window_behind[t] ? window_tail : window_stored[t];
      assign standout_window[t] = window_behind[t] ? standout_tail : standout_stored[t];
      assign level_window[t] = window_behind[t] ? level_tail : level_stored[t];
    end else begin : g_inner
      assign window[t] = window_behind[t] ? window_stored[t+1] : window_stored[t];
      assign standout_window[t] = window_behind[t] ? standout_stored[t+1] : standout_stored[t];
      assign level_window[t] = window_behind[t] ? level_stored[t+1] : level_stored[t];
    end

    always_ff @(posedge clk) begin
      if (load && fill[TAP_INDEX_W-1:0] == TAP_INDEX_W'(t)) begin
        window_stored[t]   <= read_data;
        standout_stored[t] <= read_standout;
        level_stored[t]    <= read_level;
      end else begin
        window_stored[t]   <= window[t];
        standout_stored[t] <= standout_window[t];
        level_stored[t]    <= level_window[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      in_segment   <= 1'b0;
      current      <= '0;
      window_start <= '0;
      fill         <= '0;
      released     <= '0;
    end else begin
      if (enter) begin
        in_segment   <= 1'b1;
        current      <= segment;
        window_start <= BANK_COUNT_W'(enter_offset);
        fill         <= '0;
        // Keep the base entry held even when the window starts past it, because
        // the grid writer may not have written it yet.
        released     <= segment.base;
      end else if (leave && issue) begin
        in_segment <= 1'b0;
        released   <= current.base + window_start + BANK_COUNT_W'(FILTER_TAPS);
      end else if (load) begin
        fill <= fill + 1'b1;
      end else if (shift && issue) begin
        window_start <= window_start + 1'b1;
        released     <= released + 1'b1;
      end
    end
  end

  // Fetch pointer, base + window_start + fill. The grid registers its next
  // value in copies of its own, which steer the bank read mux.
  always_comb begin
    if (enter) begin
      fetch_next = segment.base + BANK_COUNT_W'(enter_offset);
    end else if (load || (shift && issue)) begin
      fetch_next = fetch + 1'b1;
    end else begin
      fetch_next = fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      fetch <= '0;
    end else begin
      fetch <= fetch_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Filter row
  // ---------------------------------------------------------------------------
  logic  [GRID_STEP_W-1:0] fine_phase;
  logic                    mirror;
  logic  [      ROW_W-1:0] row;
  coef_t                   row_coef   [FILTER_TAPS];

  function automatic logic [GRID_STEP_W-1:0] fine_of(input logic [GRID_STEP_W-1:0] phase);
    unique case (step)
      GRID_STEP_W'(DX_1_64):      fine_of = phase << 3;
      GRID_STEP_W'(DX_1_128):     fine_of = phase << 2;
      GRID_STEP_W'(DX_1_64 * DY): fine_of = phase << 1;
      default:                    fine_of = phase;
    endcase
  endfunction

  // Row of an interpolated cell at a phase, folded at the half phase
  function automatic logic [ROW_W-1:0] row_of(input logic [GRID_STEP_W-1:0] phase);
    logic [GRID_STEP_W-1:0] fine;
    fine = fine_of(phase);
    if (fine > GRID_STEP_W'(HALF_PHASES)) begin
      row_of = ROW_W'(GRID_STEP_W'(FILTER_PHASES) - fine);
    end else begin
      row_of = ROW_W'(fine);
    end
  endfunction

  assign fine_phase = fine_of(head_phase);
  assign mirror = fine_phase > GRID_STEP_W'(HALF_PHASES);

  // The row is read from registers that hold it for both phases the next
  // head can have: the first phase at span 0, and the phase after the last
  // popped cell, so the phase arithmetic stays off the coefficient table's
  // path. Every filtered cell finds them settled, because a symbol's first
  // filtered cell waits for grid entries written well after the symbol start.
  // A bypassed cell may read a row of the previous settings after a reset or
  // flush, which its zero taps leave without effect.
  logic [GRID_STEP_W-1:0] popped_phase;
  logic [GRID_STEP_W-1:0] after_phase;
  logic [      ROW_W-1:0] first_row;
  logic                   first_zero;
  logic [      ROW_W-1:0] after_row;
  logic                   after_zero;
  logic                   row_grid;

  assign popped_phase = (!rst_n || !pop) ? '0 : head_phase;
  assign after_phase  = (popped_phase == step - 1'b1) ? '0 : popped_phase + 1'b1;

  always_ff @(posedge clk) begin
    first_row  <= row_of(first_phase);
    first_zero <= (first_phase == '0);
    if (!rst_n || pop) begin
      after_row  <= row_of(after_phase);
      after_zero <= (after_phase == '0);
    end
  end

  assign row_grid = head_valid && !preamble && head.live &&
                    ((head.span == '0) ? first_zero : after_zero) &&
                    !(two_d && head.cls == CLS_CP);

  always_comb begin
    if (row_grid) begin
      row = near_done ? ROW_W'(LOO_FULL_ROW) : ROW_W'(LOO_NEAR_ROW);
    end else if (head.span == '0) begin
      row = first_row;
    end else begin
      row = after_row;
    end
  end

  cpd_est_coef_rom u_coef (
      .fclass(fclass),
      .row   (row),
      .coef  (row_coef)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: window, coefficients and tap selects
  // ---------------------------------------------------------------------------
  // Stages 1 to 5 load on every clock, because each is read only in the clock
  // after a cell enters it, which stage_valid marks. The shift, bypass and
  // mirror selects are registered here, in copies per tap, and applied in
  // stage 2.
  logic     [PIPE_STAGES-1:0] stage_valid;
  complex_t                   s1_window     [FILTER_TAPS];
  complex_t                   s1_tail;
  coef_t                      s1_coef       [FILTER_TAPS];
  logic                       s1_shift      [FILTER_TAPS];
  logic                       s1_zero       [FILTER_TAPS];
  logic                       s1_mirror     [FILTER_TAPS];
  logic                       s1_shift_i    [FILTER_TAPS];
  logic                       s1_zero_i     [FILTER_TAPS];
  logic                       s1_shift_q    [FILTER_TAPS];
  logic                       s1_zero_q     [FILTER_TAPS];
  logic                       s1_mirror_row [FILTER_TAPS];
  side_t                      s1_side;
  logic                       s1_sign;
  logic                       s1_mark       [FILTER_TAPS];
  level_t                     s1_level      [FILTER_TAPS];
  logic                       s1_mark_tail;
  level_t                     s1_level_tail;

  // Each tap has one copy for its I product, one for its Q product and one for
  // its coefficient or its mark, so no copy drives more than a product input
  for (genvar t = 0; t < FILTER_TAPS; t++) begin : g_select
    logic shift_copy;
    logic zero_copy;
    logic mirror_copy;
    logic shift_i_copy;
    logic zero_i_copy;
    logic shift_q_copy;
    logic zero_q_copy;
    logic mirror_row_copy;

    (* keep *)
    always_ff @(posedge clk) begin
      shift_copy      <= shift;
      zero_copy       <= bypass;
      mirror_copy     <= mirror && !grid_cell;
      shift_i_copy    <= shift;
      zero_i_copy     <= bypass;
      shift_q_copy    <= shift;
      zero_q_copy     <= bypass;
      mirror_row_copy <= mirror && !grid_cell;
    end

    assign s1_shift[t]      = shift_copy;
    assign s1_zero[t]       = zero_copy;
    assign s1_mirror[t]     = mirror_copy;
    assign s1_shift_i[t]    = shift_i_copy;
    assign s1_zero_i[t]     = zero_i_copy;
    assign s1_shift_q[t]    = shift_q_copy;
    assign s1_zero_q[t]     = zero_q_copy;
    assign s1_mirror_row[t] = mirror_row_copy;
  end

  always_ff @(posedge clk) begin
    s1_tail       <= read_data;
    s1_mark_tail  <= read_standout;
    s1_level_tail <= read_level;
    for (int t = 0; t < FILTER_TAPS; t++) begin
      s1_window[t] <= window[t];
      s1_coef[t]   <= row_coef[t];
      s1_mark[t]   <= standout_window[t];
      s1_level[t]  <= level_window[t];
    end
  end

  always_ff @(posedge clk) begin
    s1_side.i        <= head.i;
    s1_side.q        <= head.q;
    s1_side.cls      <= head.cls;
    s1_side.span     <= head.span;
    s1_side.zero     <= bypass;
    s1_side.nvar     <= '0;
    s1_side.nvar_exp <= '0;
    s1_side.ref_i    <= '0;
    s1_side.ref_q    <= '0;
    s1_side.standout <= grid_cell && centre_standout;
    s1_side.touched  <= 1'b0;
    s1_sign          <= head.sign;
    if (near_pass) begin
      s1_side.kind <= RES_NEAR;
    end else if (grid_cell) begin
      s1_side.kind <= RES_FULL;
    end else if (cp_cell) begin
      s1_side.kind <= RES_CP;
    end else begin
      s1_side.kind <= RES_NONE;
    end
    s1_side.comb <= head_comb;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products and the least-squares value of a continual pilot
  // ---------------------------------------------------------------------------
  complex_t s1_taps     [FILTER_TAPS];
  coef_t    s1_row      [FILTER_TAPS];
  product_t s2_product_i[FILTER_TAPS];
  product_t s2_product_q[FILTER_TAPS];
  side_t    s2_side;

  always_comb begin
    for (int t = 0; t < FILTER_TAPS; t++) begin
      if (s1_zero_i[t]) begin
        s1_taps[t].i = '0;
      end else if (s1_shift_i[t]) begin
        s1_taps[t].i = (t == FILTER_TAPS - 1) ? s1_tail.i : s1_window[t+1].i;
      end else begin
        s1_taps[t].i = s1_window[t].i;
      end
      if (s1_zero_q[t]) begin
        s1_taps[t].q = '0;
      end else if (s1_shift_q[t]) begin
        s1_taps[t].q = (t == FILTER_TAPS - 1) ? s1_tail.q : s1_window[t+1].q;
      end else begin
        s1_taps[t].q = s1_window[t].q;
      end
      s1_row[t] = s1_mirror_row[t] ? s1_coef[FILTER_TAPS-1-t] : s1_coef[t];
    end
  end

  // ---------------------------------------------------------------------------
  // Spread term: largest coefficient and level over the marked taps
  // ---------------------------------------------------------------------------
  // Only a cell off the grid takes the term, and only on the Dx*Dy grid. Each
  // quarter of the window is reduced here and the quarters in stage 3. A
  // residual whose window holds a marked entry, other than a grid pilot's own,
  // is left out of the states.
  logic                     spread_cell;
  logic                     touched;
  logic                     tap_mark     [FILTER_TAPS];
  logic                     coef_mark    [FILTER_TAPS];
  level_t                   tap_level    [FILTER_TAPS];
  logic   [MAGNITUDE_W-1:0] tap_magnitude[FILTER_TAPS];
  logic   [MAGNITUDE_W-1:0] s2_magnitude [          4];
  level_t                   s2_level     [          4];

  assign spread_cell = s1_side.kind != RES_NEAR && s1_side.kind != RES_FULL;

  always_comb begin
    touched = 1'b0;
    for (int t = 0; t < FILTER_TAPS; t++) begin
      if (s1_shift[t]) begin
        tap_mark[t]  = (t == FILTER_TAPS - 1) ? s1_mark_tail : s1_mark[t+1];
        tap_level[t] = (t == FILTER_TAPS - 1) ? s1_level_tail : s1_level[t+1];
      end else begin
        tap_mark[t]  = s1_mark[t];
        tap_level[t] = s1_level[t];
      end
      tap_mark[t] = tap_mark[t] && !s1_zero[t] && !two_d;
      if (tap_mark[t] && (spread_cell || t != CENTRE_TAP)) begin
        touched = 1'b1;
      end
      tap_mark[t] = tap_mark[t] && spread_cell;
      if (!tap_mark[t]) begin
        tap_level[t] = '0;
      end
    end

    // Only the largest magnitude is used, so the marks are mirrored in place
    // of the coefficients, which keeps the mirror select off the magnitudes
    for (int t = 0; t < FILTER_TAPS; t++) begin
      coef_mark[t] = s1_mirror[t] ? tap_mark[FILTER_TAPS-1-t] : tap_mark[t];
      if (!coef_mark[t]) begin
        tap_magnitude[t] = '0;
      end else if (s1_coef[t] < 0) begin
        tap_magnitude[t] = MAGNITUDE_W'(-s1_coef[t]);
      end else begin
        tap_magnitude[t] = MAGNITUDE_W'(s1_coef[t]);
      end
    end
  end

  logic   [MAGNITUDE_W-1:0] pair_magnitude[FILTER_TAPS/2];
  level_t                   pair_level    [FILTER_TAPS/2];

  always_comb begin
    for (int p = 0; p < FILTER_TAPS / 2; p++) begin
      pair_magnitude[p] = larger_magnitude(tap_magnitude[2*p], tap_magnitude[2*p+1]);
      pair_level[p]     = larger_level(tap_level[2*p], tap_level[2*p+1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < 4; g++) begin
      s2_magnitude[g] <= larger_magnitude(pair_magnitude[2*g], pair_magnitude[2*g+1]);
      s2_level[g]     <= larger_level(pair_level[2*g], pair_level[2*g+1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < FILTER_TAPS; t++) begin
      s2_product_i[t] <= s1_taps[t].i * s1_row[t];
      s2_product_q[t] <= s1_taps[t].q * s1_row[t];
    end
    s2_side         <= s1_side;
    s2_side.touched <= touched;
    if (s1_side.kind == RES_CP) begin
      s2_side.ref_i <= least_squares(s1_side.i, s1_sign);
      s2_side.ref_q <= least_squares(s1_side.q, s1_sign);
    end else begin
      s2_side.ref_i <= diff_t'(s1_taps[7].i);
      s2_side.ref_q <= diff_t'(s1_taps[7].q);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: partial sums of four taps
  // ---------------------------------------------------------------------------
  quad_t                    s3_quad_i     [4];
  quad_t                    s3_quad_q     [4];
  side_t                    s3_side;
  logic   [MAGNITUDE_W-1:0] s3_magnitude;
  level_t                   s3_level;

  logic   [MAGNITUDE_W-1:0] half_magnitude[2];
  level_t                   half_level    [2];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_magnitude[h] = larger_magnitude(s2_magnitude[2*h], s2_magnitude[2*h+1]);
      half_level[h]     = larger_level(s2_level[2*h], s2_level[2*h+1]);
    end
  end

  always_ff @(posedge clk) begin
    s3_magnitude <= larger_magnitude(half_magnitude[0], half_magnitude[1]);
    s3_level     <= larger_level(half_level[0], half_level[1]);
    for (int g = 0; g < 4; g++) begin
      s3_quad_i[g] <= quad_t'(s2_product_i[4*g]) + quad_t'(s2_product_i[4*g+1]) +
                      quad_t'(s2_product_i[4*g+2]) + quad_t'(s2_product_i[4*g+3]);
      s3_quad_q[g] <= quad_t'(s2_product_q[4*g]) + quad_t'(s2_product_q[4*g+1]) +
                      quad_t'(s2_product_q[4*g+2]) + quad_t'(s2_product_q[4*g+3]);
    end
    s3_side <= s2_side;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: filter total and rotate-back turn
  // ---------------------------------------------------------------------------
  sum_t                  s4_total_i;
  sum_t                  s4_total_q;
  logic   [   BIN_W-1:0] s4_turn;
  side_t                 s4_side;
  logic   [SQUARE_W-1:0] s4_square;
  level_t                s4_level;

  always_ff @(posedge clk) begin
    s4_square <= SQUARE_W'(s3_magnitude) * SQUARE_W'(s3_magnitude);
    s4_level <= s3_level;
    s4_total_i <= sum_t'(s3_quad_i[0]) + sum_t'(s3_quad_i[1]) + sum_t'(s3_quad_i[2]) +
                  sum_t'(s3_quad_i[3]);
    s4_total_q <= sum_t'(s3_quad_q[0]) + sum_t'(s3_quad_q[1]) + sum_t'(s3_quad_q[2]) +
                  sum_t'(s3_quad_q[3]);
    s4_turn <= BIN_W'((TURN_W'(s3_side.span) - TURN_W'(SPAN_CENTRE)) * TURN_W'(tau));
    s4_side <= s3_side;
  end

  // X = (a^2 (16 + m) 2^b) >> 32 for the level 16 b + m, saturated
  logic [SPREAD_PRODUCT_W-1:0] spread_product;
  logic [   SPREAD_WIDE_W-1:0] spread_wide;
  logic [   SPREAD_HIGH_W-1:0] spread_high;
  logic [         NOISE_W-1:0] spread;
  logic                        s5_preamble;
  logic [         NOISE_W-1:0] s5_spread;

  assign spread_product = SPREAD_PRODUCT_W'(s4_square) *
                          SPREAD_PRODUCT_W'({1'b1, s4_level[LEVEL_FRAC-1:0]});
  assign spread_wide = SPREAD_WIDE_W'(spread_product) << s4_level[LEVEL_W-1:LEVEL_FRAC];
  assign spread_high = SPREAD_HIGH_W'(spread_wide >> SPREAD_SHIFT);
  assign spread = (spread_high[SPREAD_HIGH_W-1:NOISE_W] != '0) ? '1 : spread_high[NOISE_W-1:0];

  // ---------------------------------------------------------------------------
  // Stage 5: centred estimate and rotate-back phase
  // ---------------------------------------------------------------------------
  est_sample_t s5_h_i;
  est_sample_t s5_h_q;
  phase_t      s5_phase;
  side_t       s5_side;

  est_sample_t s5_u_i;
  est_sample_t s5_u_q;
  logic        s5_grid;

  // At a grid pilot the filter ran a leave-one-out row, and the estimate is
  // the pilot itself, as row 0 would give.
  always_ff @(posedge clk) begin
    s5_u_i      <= round_filter(s4_total_i);
    s5_u_q      <= round_filter(s4_total_q);
    s5_phase    <= phase_t'(-{s4_turn, 4'd0});
    s5_side     <= s4_side;
    s5_preamble <= preamble;
    s5_spread   <= spread;
  end

  assign s5_grid = (s5_side.kind == RES_NEAR) || (s5_side.kind == RES_FULL);
  assign s5_h_i  = s5_grid ? est_sample_t'(s5_side.ref_i) : s5_u_i;
  assign s5_h_q  = s5_grid ? est_sample_t'(s5_side.ref_q) : s5_u_q;

  // ---------------------------------------------------------------------------
  // Stages 6 to 9: rotate back by the centre delay
  // ---------------------------------------------------------------------------
  est_sample_t back_i;
  est_sample_t back_q;
  side_t       rot_side[ROT_LATENCY];

  cpd_est_rotator u_back (
      .clk  (clk),
      .en   (1'b1),
      .in_i (s5_h_i),
      .in_q (s5_h_q),
      .phase(s5_phase),
      .out_i(back_i),
      .out_q(back_q)
  );

  // ---------------------------------------------------------------------------
  // Held cell, erased cells and the zone near 0 Hz
  // ---------------------------------------------------------------------------
  logic held_cell;
  logic zone_cell;
  logic double_cell;
  logic erase_cell;

  assign held_cell = s5_side.cls == CLS_DATA && s5_side.span == erase_span;
  assign zone_cell = erase_zone && s5_side.span >= erase_zone_first &&
                     s5_side.span <= erase_zone_last;
  assign double_cell = held_cell && correct && !zone_cell;
  assign erase_cell = s5_side.cls == CLS_DATA && ((erase && s5_side.span == erase_span) ||
                      (erase_other && s5_side.span == erase_other_span) || zone_cell);

  function automatic fft_sample_t sat_cell(input fft_sample_t value, input fft_sample_t dc);
    logic signed [FFT_W:0] total;
    total = {value[FFT_W-1], value} - {dc[FFT_W-1], dc};
    if (total > (FFT_W + 1)'(131071)) begin
      sat_cell = 18'sd131071;
    end else if (total < -(FFT_W + 1)'(131072)) begin
      sat_cell = -18'sd131072;
    end else begin
      sat_cell = fft_sample_t'(total);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cell noise value with its spread term, as mantissa and exponent
  // ---------------------------------------------------------------------------
  // The group's noise value is ready five clocks after the group's first
  // issue, when that cell enters the rotator, so the variance is written in
  // the rotator's second stage.
  logic [     NOISE_W-1:0] s6_noise;
  logic [     NOISE_W-1:0] s6_spread;
  logic                    s6_double;
  logic                    s6_erase;
  logic [       NOISE_W:0] noise_sum;
  logic [     NOISE_W-1:0] cell_noise;
  logic [  NVAR_MSB_W-1:0] noise_msb;
  logic [  NVAR_MSB_W-1:0] noise_shift;

  always_ff @(posedge clk) begin
    s6_noise  <= s5_preamble ? '0 : noise_value;
    s6_spread <= s5_spread;
    s6_double <= double_cell;
    s6_erase  <= erase_cell;
  end

  assign noise_sum = {1'b0, s6_noise} + {1'b0, s6_spread};
  assign cell_noise = (s6_noise == '0) ? '0 : (noise_sum[NOISE_W] ? '1 : noise_sum[NOISE_W-1:0]);
  assign noise_msb = leading_one(cell_noise);
  assign noise_shift = (noise_msb > NVAR_MSB_W'(NVAR_W - 1)) ? noise_msb - NVAR_MSB_W'(NVAR_W - 1) :
                       '0;

  // The corrected held cell takes min(2^32 - 1, 2 v), from the split of v
  logic [    NVAR_W-1:0] double_nvar;
  logic [NVAR_EXP_W-1:0] double_exp;

  always_comb begin
    if (cell_noise[NOISE_W-1]) begin
      double_nvar = '1;
      double_exp  = NVAR_EXP_W'(NOISE_W - NVAR_W);
    end else if (noise_shift == '0 && !cell_noise[NVAR_W-1]) begin
      double_nvar = {cell_noise[NVAR_W-2:0], 1'b0};
      double_exp  = '0;
    end else begin
      double_nvar = NVAR_W'(cell_noise >> noise_shift);
      double_exp  = NVAR_EXP_W'(noise_shift) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotator side stages
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    rot_side[0] <= s5_side;
    if (double_cell) begin
      rot_side[0].i <= sat_cell(s5_side.i, correct_i);
      rot_side[0].q <= sat_cell(s5_side.q, correct_q);
    end
    if (s5_grid) begin
      rot_side[0].ref_i <= s5_side.ref_i - diff_t'(s5_u_i);
      rot_side[0].ref_q <= s5_side.ref_q - diff_t'(s5_u_q);
    end

    rot_side[1]          <= rot_side[0];
    rot_side[1].nvar     <= NVAR_W'(cell_noise >> noise_shift);
    rot_side[1].nvar_exp <= NVAR_EXP_W'(noise_shift);
    if (s6_double) begin
      rot_side[1].nvar     <= double_nvar;
      rot_side[1].nvar_exp <= double_exp;
    end
    if (s6_erase) begin
      rot_side[1].nvar     <= '0;
      rot_side[1].nvar_exp <= '0;
    end

    for (int p = 2; p < ROT_LATENCY; p++) begin
      rot_side[p] <= rot_side[p-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[PIPE_STAGES-2:0], issue_any};
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  side_t                      last_side;
  result_t                    result;
  result_t                    fifo_head;
  logic    [FIFO_COUNT_W-1:0] fifo_count;
  logic    [  FIFO_COUNT_W:0] committed;

  est_sample_t out_h_i;
  est_sample_t out_h_q;

  // An off-grid continual pilot leaves with the mean of its estimate and its own
  // value, while its residual compares the two
  assign last_side = rot_side[ROT_LATENCY-1];
  assign out_h_i = (last_side.kind == RES_CP) ? pilot_mean(back_i, last_side.ref_i) : back_i;
  assign out_h_q = (last_side.kind == RES_CP) ? pilot_mean(back_q, last_side.ref_q) : back_q;
  assign result = '{
          i: last_side.i,
          q: last_side.q,
          h_i: last_side.zero ? '0 : out_h_i,
          h_q: last_side.zero ? '0 : out_h_q,
          nvar: last_side.nvar,
          nvar_exp: last_side.nvar_exp,
          cls: last_side.cls,
          span: last_side.span,
          first: last_side.span == '0,
          last: last_side.span == span_t'(SPAN_CELLS - 1)
      };

  always_comb begin
    committed = (FIFO_COUNT_W + 1)'(fifo_count);
    for (int s = 0; s < PIPE_STAGES; s++) begin
      committed = committed + (FIFO_COUNT_W + 1)'(stage_valid[s]);
    end
  end

  assign credit = rst_n && (committed < (FIFO_COUNT_W + 1)'(FIFO_DEPTH));

  // The head leaves from a register, so the port sees no pointer decode
  cpd_est_fifo #(
      .DEPTH  (FIFO_DEPTH),
      .WIDTH  ($bits(result_t)),
      .OUT_REG(1'b1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stage_valid[PIPE_STAGES-1] && last_side.kind != RES_NEAR),
      .push_data(result),
      .pop      (out.valid && out.ready),
      .pop_data (fifo_head),
      .count    (fifo_count)
  );

  assign out.valid    = (fifo_count != '0);
  assign out.i        = fifo_head.i;
  assign out.q        = fifo_head.q;
  assign out.h_i      = fifo_head.h_i;
  assign out.h_q      = fifo_head.h_q;
  assign out.nvar     = fifo_head.nvar;
  assign out.nvar_exp = fifo_head.nvar_exp;
  assign out.cls      = fifo_head.cls;
  assign out.span     = fifo_head.span;
  assign out.first    = fifo_head.first;
  assign out.last     = fifo_head.last;
  assign out.desc     = desc;

  // ---------------------------------------------------------------------------
  // Residual path
  // ---------------------------------------------------------------------------
  cpd_est_residual u_residual (
      .clk            (clk),
      .rst_n          (rst_n),
      .fclass         (fclass),
      .two_d          (two_d),
      .step           (step),
      .comb           (last_side.comb),
      .valid          (stage_valid[PIPE_STAGES-1]),
      .kind           (last_side.kind),
      .standout       (last_side.standout),
      .touched        (last_side.touched),
      .span           (last_side.span),
      .head_live      (head_live),
      .head_stop      (head_stop),
      .tail_live      (tail_live),
      .tail_start     (tail_start),
      .ref_i          (last_side.ref_i),
      .ref_q          (last_side.ref_q),
      .estimate_i     (back_i),
      .estimate_q     (back_q),
      .reference_valid(reference_valid),
      .reference      (reference),
      .out_valid      (residual_valid),
      .out_skip       (residual_skip),
      .out_cp         (residual_cp),
      .out_replaced   (residual_replaced),
      .out_measured   (residual_measured),
      .out_value      (residual)
  );

endmodule
