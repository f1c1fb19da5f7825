// =============================================================================
// cpd_est_noise.sv : noise variance per carrier group from CP residuals
// =============================================================================

module cpd_est_noise
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // symbol control, settings valid from the clock after symbol_start
    input  logic                        symbol_start,
    input  logic                        preamble,
    input  logic                        flush,
    input  logic        [    EXP_W-1:0] exponent,
    input  logic                        data_end,
    // continual pilots of the arriving symbol, after derotation
    input  logic                        cp_valid,
    input  logic        [CP_SLOT_W-1:0] cp_slot,
    input  logic        [  GROUP_W-1:0] cp_group,
    input  fft_sample_t                 cp_i,
    input  fft_sample_t                 cp_q,
    // read port for the emitted symbol
    input  logic        [  GROUP_W-1:0] read_group,
    output logic        [  NOISE_W-1:0] read_value
);

  localparam int unsigned DELTA_W = EXP_W + 1;
  localparam int unsigned ALIGN_W = FFT_W + NOISE_ALIGN_LIMIT;
  localparam int unsigned DIFF_W = ALIGN_W + 1;
  localparam int unsigned ENERGY_W = 2 * DIFF_W;
  localparam int unsigned GROUP_SHIFT = 2;
  localparam int unsigned GLOBAL_SHIFT = 4;
  localparam int unsigned SHIFT_AMOUNT_W = 2;
  localparam int unsigned RESCALE_W = NOISE_W + 2 * NOISE_ALIGN_LIMIT;

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [ALIGN_W-1:0] align_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [NOISE_W:0] step_t;

  function automatic logic [NOISE_W-1:0] average(
      input logic [NOISE_W-1:0] state, input logic [NOISE_W-1:0] sample, input int unsigned shift);
    step_t delta;
    delta   = step_t'({1'b0, sample}) - step_t'({1'b0, state});
    average = NOISE_W'(step_t'({1'b0, state}) + (delta >>> shift));
  endfunction

  // Held CP value times 2^shift, rounded half away from zero
  function automatic align_t align(input fft_sample_t value, input delta_t shift);
    align_t                      wide;
    align_t                      magnitude;
    logic   [SHIFT_AMOUNT_W-1:0] amount;
    wide   = align_t'(value);
    amount = (shift < 0) ? SHIFT_AMOUNT_W'(-shift) : SHIFT_AMOUNT_W'(shift);
    if (shift >= 0) begin
      align = wide <<< amount;
    end else begin
      magnitude = (wide < 0) ? -wide : wide;
      magnitude = (magnitude + (align_t'(1) <<< (amount - 1'b1))) >>> amount;
      align     = (wide < 0) ? -magnitude : magnitude;
    end
  endfunction

  // Noise state times 4^shift, saturated upwards and truncated downwards
  function automatic logic [NOISE_W-1:0] rescale(input logic [NOISE_W-1:0] state,
                                                 input delta_t shift);
    logic [     RESCALE_W-1:0] wide;
    logic [SHIFT_AMOUNT_W-1:0] amount;
    amount = (shift < 0) ? SHIFT_AMOUNT_W'(-shift) : SHIFT_AMOUNT_W'(shift);
    wide   = RESCALE_W'(state) << {amount, 1'b0};
    if (shift >= 0) begin
      rescale = (wide > RESCALE_W'({NOISE_W{1'b1}})) ? '1 : NOISE_W'(wide);
    end else begin
      rescale = state >> {amount, 1'b0};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol settings, one clock after the start
  // ---------------------------------------------------------------------------
  logic               setup;
  logic   [EXP_W-1:0] history_exponent;
  logic   [EXP_W-1:0] state_exponent;
  logic               history_valid;
  logic               state_any;
  delta_t             history_delta;
  delta_t             history_shift;
  delta_t             state_shift;
  logic               state_restart;
  logic               update_enable;

  assign history_delta = delta_t'({1'b0, history_exponent}) - delta_t'({1'b0, exponent});
  assign state_shift = delta_t'({1'b0, state_exponent}) - delta_t'({1'b0, exponent});
  assign state_restart = (state_shift > delta_t'(NOISE_ALIGN_LIMIT)) ||
                         (state_shift < -delta_t'(NOISE_ALIGN_LIMIT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup <= 1'b0;
    end else begin
      setup <= symbol_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_exponent <= '0;
      state_exponent   <= '0;
      history_valid    <= 1'b0;
      history_shift    <= '0;
      update_enable    <= 1'b0;
    end else begin
      if (setup && !preamble) begin
        state_exponent <= exponent;
        history_shift <= history_delta;
        update_enable  <= history_valid && !flush &&
                          (history_delta <= delta_t'(NOISE_ALIGN_LIMIT)) &&
                          (history_delta >= -delta_t'(NOISE_ALIGN_LIMIT));
        if (flush) begin
          history_valid <= 1'b0;
        end
      end else if (setup) begin
        update_enable <= 1'b0;
      end
      if (data_end) begin
        history_valid    <= 1'b1;
        history_exponent <= exponent;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Residual against the previous data symbol
  // ---------------------------------------------------------------------------
  fft_sample_t               history_i  [CP_SLOTS];
  fft_sample_t               history_q  [CP_SLOTS];
  diff_t                     diff_i;
  diff_t                     diff_q;
  logic                      diff_valid;
  logic        [GROUP_W-1:0] diff_group;

  always_ff @(posedge clk) begin
    if (cp_valid) begin
      history_i[cp_slot] <= cp_i;
      history_q[cp_slot] <= cp_q;
      diff_i             <= diff_t'(cp_i) - diff_t'(align(history_i[cp_slot], history_shift));
      diff_q             <= diff_t'(cp_q) - diff_t'(align(history_q[cp_slot], history_shift));
      diff_group         <= cp_group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid <= 1'b0;
    end else begin
      diff_valid <= cp_valid && update_enable;
    end
  end

  // ---------------------------------------------------------------------------
  // Residual energy, half of |Y_l - Y_l-1|^2
  // ---------------------------------------------------------------------------
  logic [ENERGY_W-1:0] energy_wide;
  logic [ NOISE_W-1:0] energy;
  logic                energy_valid;
  logic [ GROUP_W-1:0] energy_group;

  assign energy_wide = (ENERGY_W'(diff_i * diff_i) + ENERGY_W'(diff_q * diff_q)) >> 1;

  always_ff @(posedge clk) begin
    if (diff_valid) begin
      energy       <= (energy_wide > ENERGY_W'({NOISE_W{1'b1}})) ? '1 : NOISE_W'(energy_wide);
      energy_group <= diff_group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_valid <= 1'b0;
    end else begin
      energy_valid <= diff_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Running averages, rescaled at each data symbol's start
  // ---------------------------------------------------------------------------
  // The states follow the exponent of the newest data symbol. Every state is
  // rescaled in parallel once per symbol, so no state needs its own exponent.
  logic [   NOISE_W-1:0] next_value           [NUM_GROUPS];
  logic [NUM_GROUPS-1:0] next_valid;
  logic [   NOISE_W-1:0] next_global;
  logic                  next_global_valid;
  logic [   NOISE_W-1:0] current_value        [NUM_GROUPS];
  logic [NUM_GROUPS-1:0] current_valid;
  logic [   NOISE_W-1:0] current_global;
  logic                  current_global_valid;
  logic [   NOISE_W-1:0] scaled_value         [NUM_GROUPS];
  logic [   NOISE_W-1:0] scaled_global;
  logic                  rescale_now;

  assign rescale_now   = setup && !preamble;
  assign state_any     = next_global_valid;
  assign scaled_global = rescale(next_global, state_shift);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      scaled_value[g] = rescale(next_value[g], state_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (rescale_now) begin
      next_value     <= scaled_value;
      current_value  <= scaled_value;
      next_global    <= scaled_global;
      current_global <= scaled_global;
    end else if (energy_valid) begin
      next_value[energy_group] <= next_valid[energy_group] ? average(
          next_value[energy_group], energy, GROUP_SHIFT
      ) : energy;
      next_global <= next_global_valid ? average(next_global, energy, GLOBAL_SHIFT) : energy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid           <= '0;
      next_global_valid    <= 1'b0;
      current_valid        <= '0;
      current_global_valid <= 1'b0;
    end else if (rescale_now) begin
      if (state_any && state_restart) begin
        next_valid           <= '0;
        next_global_valid    <= 1'b0;
        current_valid        <= '0;
        current_global_valid <= 1'b0;
      end else begin
        current_valid        <= next_valid;
        current_global_valid <= next_global_valid;
      end
    end else if (energy_valid) begin
      next_valid[energy_group] <= 1'b1;
      next_global_valid        <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // A measured variance reads at least 1, so 0 marks a group with no
  // measurement yet and the equalizer gives its cells weight 0.
  always_comb begin
    if (read_group < GROUP_W'(NUM_GROUPS) && current_valid[read_group]) begin
      read_value = (current_value[read_group] == '0) ? NOISE_W'(1) : current_value[read_group];
    end else if (current_global_valid) begin
      read_value = (current_global == '0) ? NOISE_W'(1) : current_global;
    end else begin
      read_value = '0;
    end
  end

endmodule
