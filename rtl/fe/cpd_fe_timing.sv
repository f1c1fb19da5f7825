// =============================================================================
// cpd_fe_timing.sv : Farrow timing NCO, step register and apply points
// =============================================================================

module cpd_fe_timing
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Step selection
    input logic                     manual,
    input logic                     loops_open,
    input logic                     bw6,
    input logic        [STEP_W-1:0] man_step,
    input logic signed [STEP_W-1:0] step_corr,
    input logic signed [STEP_W-1:0] step_jump,
    input logic                     boundary,

    // Posted corrections and restart requests
    input logic                    apply_valid,
    input elem_index_t             apply_index,
    input logic signed [NCO_W-1:0] apply_word,
    input logic                    restart_req,
    input elem_index_t             restart_index,

    // One strobe per resampler input sample
    input  logic                   in_valid,
    output logic                   fire,
    output logic signed [MU_W-1:0] mu_offset,

    // Word and restart handed to the input side, by input-sample index
    output logic                     word_load,
    output logic signed  [NCO_W-1:0] word_value,
    output logic                     restart_load,
    output input_index_t             word_load_index,
    output input_index_t             restart_load_index,
    output logic                     restart_active,
    output elem_index_t              restart_at,

    // Base of a recent output, for the DC reports. Only the history bits of
    // the index are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elem_index_t  lookup_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output input_index_t lookup_base
);

  localparam int unsigned ADVANCE_W = STEP_W + 1;
  localparam int unsigned HISTORY = 16;  // outputs a late request may reach back
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam logic [WAIT_W-1:0] FIRST_WAIT = WAIT_W'(HALF_TAPS);

  logic        [   STEP_W-1:0] nominal;
  logic signed [   STEP_W+1:0] closed_step;
  logic        [   STEP_W-1:0] step_limited;
  logic signed [   STEP_W+1:0] jump_step;
  logic        [   STEP_W-1:0] jump_limited;
  logic        [   STEP_W-1:0] step_next;
  logic        [   STEP_W-1:0] step;
  logic        [   STEP_W-1:0] step_used;
  logic        [   WAIT_W-1:0] wait_count;
  logic        [STEP_FRAC-1:0] frac;
  logic        [ADVANCE_W-1:0] advance;

  // ---------------------------------------------------------------------------
  // Step values
  // ---------------------------------------------------------------------------
  // The channel mode is static and stable for at least a clock before the
  // reset ends, so the nominal step is a register that loads in every clock.
  always_ff @(posedge clk) begin
    nominal <= bw6 ? STEP_NOM_6 : STEP_NOM_8;
  end

  assign closed_step = (STEP_W + 2)'({2'b00, nominal}) + (STEP_W + 2)'(step_corr);

  always_comb begin
    if (closed_step < $signed((STEP_W + 2)'({2'b00, STEP_MIN}))) begin
      step_limited = STEP_MIN;
    end else if (closed_step[STEP_W+1:STEP_W] != 2'b00) begin
      step_limited = '1;
    end else begin
      step_limited = closed_step[STEP_W-1:0];
    end
  end

  // The output a post names advances once by its step plus the position step
  assign jump_step = (STEP_W + 2)'({2'b00, step_limited}) + (STEP_W + 2)'(step_jump);

  always_comb begin
    if (jump_step < $signed((STEP_W + 2)'({2'b00, STEP_MIN}))) begin
      jump_limited = STEP_MIN;
    end else if (jump_step[STEP_W+1:STEP_W] != 2'b00) begin
      jump_limited = '1;
    end else begin
      jump_limited = jump_step[STEP_W-1:0];
    end
  end

  always_comb begin
    if (!manual) begin
      step_next = nominal;
    end else if (loops_open) begin
      step_next = (man_step < STEP_MIN) ? STEP_MIN : man_step;
    end else begin
      step_next = step_limited;
    end
  end

  // ---------------------------------------------------------------------------
  // Posted correction and restart
  // ---------------------------------------------------------------------------
  elem_index_t               out_count;
  input_index_t              mix_count;
  input_index_t              fire_load;
  input_index_t              history         [HISTORY];

  // Requests are registered first and sorted in the next clock into those
  // whose output is still to come and those whose output was formed lately.
  logic                      post_new;
  logic                      restart_new;
  elem_index_t               post_index;
  logic         [STEP_W-1:0] post_step;
  logic         [STEP_W-1:0] post_advance;
  logic signed  [ NCO_W-1:0] post_word;
  elem_index_t               post_age;
  elem_index_t               restart_age;
  logic                      post_late;
  logic                      restart_late;

  logic                      post_pending;
  logic                      post_armed;
  logic                      restart_pending;
  logic                      restart_armed;
  logic                      apply_now;
  logic                      restart_now;

  assign fire_load    = mix_count + input_index_t'(NCO_LEAD - HALF_TAPS - 1);
  assign post_age     = out_count - post_index;
  assign restart_age  = out_count - restart_at;
  assign post_late    = (post_age != '0) && (post_age <= elem_index_t'(HISTORY));
  assign restart_late = (restart_age != '0) && (restart_age <= elem_index_t'(HISTORY));
  assign apply_now    = fire && post_armed;
  assign restart_now  = fire && restart_armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_new    <= 1'b0;
      restart_new <= 1'b0;
    end else begin
      post_new    <= apply_valid && !manual;
      restart_new <= restart_req && !manual;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_valid) begin
      post_index <= apply_index;
      post_step  <= step_limited;
      post_advance <= jump_limited;
      post_word  <= apply_word;
    end
    if (restart_req) begin
      restart_at <= restart_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_pending    <= 1'b0;
      restart_pending <= 1'b0;
    end else begin
      if (post_new) begin
        post_pending <= !post_late;
      end else if (apply_now) begin
        post_pending <= 1'b0;
      end

      if (restart_new) begin
        restart_pending <= !restart_late;
      end else if (restart_now) begin
        restart_pending <= 1'b0;
      end
    end
  end

  // The compares are registered. Fires are at least four clocks apart, so a
  // compare one clock old is always current at the next fire.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_armed    <= 1'b0;
      restart_armed <= 1'b0;
    end else begin
      post_armed    <= post_pending && !apply_now && (post_index == out_count);
      restart_armed <= restart_pending && !restart_now && (restart_at == out_count);
    end
  end

  // Base of each recent output, already advanced to the sample before J
  always_ff @(posedge clk) begin
    if (fire) begin
      history[out_count[HISTORY_W-1:0]] <= fire_load;
    end
  end

  assign lookup_base = history[lookup_index[HISTORY_W-1:0]];

  // ---------------------------------------------------------------------------
  // Step register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || (manual && boundary)) begin
      step <= step_next;
    end else if (apply_now) begin
      step <= post_step;
    end
  end

  assign step_used = post_armed ? post_advance : step;

  // ---------------------------------------------------------------------------
  // Output position
  // ---------------------------------------------------------------------------
  assign fire      = in_valid && (wait_count == '0);
  assign mu_offset = {~frac[STEP_FRAC-1], frac[STEP_FRAC-2-:MU_W-1]};
  assign advance   = ADVANCE_W'(frac) + ADVANCE_W'(step_used);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= FIRST_WAIT;
      frac       <= '0;
      out_count  <= '0;
      mix_count  <= '0;
    end else begin
      if (fire) begin
        wait_count <= WAIT_W'(advance[ADVANCE_W-1:STEP_FRAC]) - 1'b1;
        frac       <= advance[STEP_FRAC-1:0];
        out_count  <= out_count + 1'b1;
      end else if (in_valid) begin
        wait_count <= wait_count - 1'b1;
      end
      if (in_valid) begin
        mix_count <= mix_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-over to the input side
  // ---------------------------------------------------------------------------

  // The firing sample is b + HALF_TAPS. The input side acts on sample
  // J - 1 = b + NCO_LEAD - 1, after it has used the old word.
  logic word_late;
  logic restart_in_late;

  assign word_late       = post_new && post_late;
  assign restart_in_late = restart_new && restart_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_load      <= 1'b0;
      restart_load   <= 1'b0;
      restart_active <= 1'b0;
    end else begin
      word_load    <= apply_now || word_late;
      restart_load <= restart_now || restart_in_late;
      if (restart_req && !manual) begin
        restart_active <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restart_in_late) begin
      restart_load_index <= history[restart_at[HISTORY_W-1:0]];
    end else if (restart_now) begin
      restart_load_index <= fire_load;
    end
    if (word_late) begin
      word_load_index <= history[post_index[HISTORY_W-1:0]];
    end else if (apply_now) begin
      word_load_index <= fire_load;
    end
    if (apply_now || word_late) begin
      word_value <= post_word;
    end
  end

endmodule
