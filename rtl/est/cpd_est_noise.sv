// =============================================================================
// cpd_est_noise.sv : noise variance per carrier group from CP residuals
// =============================================================================

module cpd_est_noise
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // symbol control
    input  logic                        symbol_start,
    input  logic                        flush,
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

  localparam int unsigned DIFF_W = FFT_W + 1;
  localparam int unsigned ENERGY_W = 2 * DIFF_W;
  localparam int unsigned GROUP_SHIFT = 2;
  localparam int unsigned GLOBAL_SHIFT = 4;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [NOISE_W:0] step_t;

  function automatic logic [NOISE_W-1:0] average(
      input logic [NOISE_W-1:0] state, input logic [NOISE_W-1:0] sample, input int unsigned shift);
    step_t delta;
    delta   = step_t'({1'b0, sample}) - step_t'({1'b0, state});
    average = NOISE_W'(step_t'({1'b0, state}) + (delta >>> shift));
  endfunction

  // ---------------------------------------------------------------------------
  // Residual against the previous data symbol
  // ---------------------------------------------------------------------------
  fft_sample_t               history_i     [CP_SLOTS];
  fft_sample_t               history_q     [CP_SLOTS];
  logic                      history_valid;

  diff_t                     diff_i;
  diff_t                     diff_q;
  logic                      diff_valid;
  logic        [GROUP_W-1:0] diff_group;

  always_ff @(posedge clk) begin
    if (cp_valid) begin
      history_i[cp_slot] <= cp_i;
      history_q[cp_slot] <= cp_q;
      diff_i             <= diff_t'(cp_i) - diff_t'(history_i[cp_slot]);
      diff_q             <= diff_t'(cp_q) - diff_t'(history_q[cp_slot]);
      diff_group         <= cp_group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= 1'b0;
      diff_valid    <= 1'b0;
    end else begin
      if (symbol_start && flush) begin
        history_valid <= 1'b0;
      end else if (data_end) begin
        history_valid <= 1'b1;
      end
      diff_valid <= cp_valid && history_valid;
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
  // Running averages, updated for the next symbol
  // ---------------------------------------------------------------------------
  logic [   NOISE_W-1:0] next_value           [NUM_GROUPS];
  logic [NUM_GROUPS-1:0] next_valid;
  logic [   NOISE_W-1:0] next_global;
  logic                  next_global_valid;
  logic [   NOISE_W-1:0] current_value        [NUM_GROUPS];
  logic [NUM_GROUPS-1:0] current_valid;
  logic [   NOISE_W-1:0] current_global;
  logic                  current_global_valid;

  always_ff @(posedge clk) begin
    if (energy_valid) begin
      next_value[energy_group] <= next_valid[energy_group] ? average(
          next_value[energy_group], energy, GROUP_SHIFT
      ) : energy;
      next_global <= next_global_valid ? average(next_global, energy, GLOBAL_SHIFT) : energy;
    end
    if (symbol_start) begin
      current_value  <= next_value;
      current_global <= next_global;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid           <= '0;
      next_global_valid    <= 1'b0;
      current_valid        <= '0;
      current_global_valid <= 1'b0;
    end else begin
      if (energy_valid) begin
        next_valid[energy_group] <= 1'b1;
        next_global_valid        <= 1'b1;
      end
      if (symbol_start) begin
        current_valid        <= next_valid;
        current_global_valid <= next_global_valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  always_comb begin
    if (read_group < GROUP_W'(NUM_GROUPS) && current_valid[read_group]) begin
      read_value = current_value[read_group];
    end else if (current_global_valid) begin
      read_value = current_global;
    end else begin
      read_value = '0;
    end
  end

endmodule
