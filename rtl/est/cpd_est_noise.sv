// =============================================================================
// cpd_est_noise.sv : group and global noise averages
// =============================================================================

module cpd_est_noise
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // symbol control, settings valid from the clock after symbol_start
    input  logic               symbol_start,
    input  logic               preamble,
    input  logic [  EXP_W-1:0] exponent,
    // group read at the first cell of a group, value four clocks later
    input  logic               read,
    input  logic [GROUP_W-1:0] read_group,
    output logic [NOISE_W-1:0] read_value,
    // residuals in span order
    input  logic               residual_valid,
    input  logic               residual_skip,
    input  logic               residual_cp,
    input  logic               residual_replaced,
    input  logic               residual_measured,
    input  logic [NOISE_W-1:0] residual,
    output logic               busy,
    // CP reference within the symbol
    output logic               reference_valid,
    output logic [NOISE_W-1:0] reference
);

  localparam int unsigned DELTA_W = EXP_W + 1;
  localparam int unsigned ENTRY_W = 1 + EXP_W + NOISE_W;
  localparam int unsigned WIDE_W = NOISE_W + 2 * NOISE_ALIGN_LIMIT;
  localparam int unsigned DIFFERENCE_W = WIDE_W + 1;
  localparam int unsigned PRODUCT_W = NOISE_W + FALL_FACTOR_W;
  localparam int unsigned HELD_COUNT_W = $clog2(GLOBAL_HELD + 1);
  localparam int unsigned YOUNG_COUNT_W = $clog2(GLOBAL_YOUNG + 1);

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [DIFFERENCE_W-1:0] difference_t;

  typedef struct packed {
    logic               valid;
    logic [NOISE_W-1:0] value;
  } aligned_t;

  // Value of a state stamped with exponent own, read at the current exponent
  function automatic aligned_t align(input logic valid, input logic [EXP_W-1:0] own,
                                     input logic [NOISE_W-1:0] value,
                                     input logic [EXP_W-1:0] current);
    delta_t              delta;
    logic   [WIDE_W-1:0] wide;
    delta = delta_t'({1'b0, own}) - delta_t'({1'b0, current});
    wide  = '0;
    align = '{valid: 1'b0, value: '0};
    if (valid && delta <= delta_t'(NOISE_ALIGN_LIMIT) && delta >= -delta_t'(NOISE_ALIGN_LIMIT)) begin
      align.valid = 1'b1;
      unique case (delta)
        delta_t'(1): wide = WIDE_W'(value) << 2;
        delta_t'(2): wide = WIDE_W'(value) << 4;
        delta_t'(-1): wide = WIDE_W'(value >> 2);
        delta_t'(-2): wide = WIDE_W'(value >> 4);
        default: wide = WIDE_W'(value);
      endcase
      align.value = (wide > WIDE_W'({NOISE_W{1'b1}})) ? '1 : NOISE_W'(wide);
    end
  endfunction

  // Exponents that a stored state may carry and still be read, from two steps
  // below the symbol's own to two above it
  localparam int unsigned STEP_CASES = 2 * NOISE_ALIGN_LIMIT + 1;

  typedef logic [DELTA_W-1:0] step_exponent_t[STEP_CASES];

  // align() for a table entry, with the exponent compare reduced to equality
  // against per-symbol registers
  function automatic aligned_t align_entry(input logic valid, input logic [EXP_W-1:0] own,
                                           input logic [NOISE_W-1:0] value,
                                           input step_exponent_t targets);
    logic [STEP_CASES-1:0] hit;
    logic                  clip_two;
    logic                  clip_four;
    for (int c = 0; c < STEP_CASES; c++) begin
      hit[c] = valid && DELTA_W'(own) == targets[c];
    end
    clip_two = value[NOISE_W-1-:2] != '0;
    clip_four = value[NOISE_W-1-:4] != '0;
    align_entry.valid = |hit;
    align_entry.value = ({NOISE_W{hit[0]}} & (value >> 4)) |
                        ({NOISE_W{hit[1]}} & (value >> 2)) |
                        ({NOISE_W{hit[2]}} & value) |
                        ({NOISE_W{hit[3]}} & (clip_two ? '1 : value << 2)) |
                        ({NOISE_W{hit[4]}} & (clip_four ? '1 : value << 4));
  endfunction

  function automatic logic [NOISE_W-1:0] median(
      input logic [NOISE_W-1:0] a, input logic [NOISE_W-1:0] b, input logic [NOISE_W-1:0] c);
    logic [NOISE_W-1:0] low;
    logic [NOISE_W-1:0] high;
    low    = (a < b) ? a : b;
    high   = (a < b) ? b : a;
    median = (high < c) ? high : ((low > c) ? low : c);
  endfunction

  function automatic logic [NOISE_W-1:0] average(
      input logic [NOISE_W-1:0] state, input difference_t delta, input int unsigned shift);
    average = NOISE_W'(difference_t'({1'b0, state}) + (delta >>> shift));
  endfunction

  // ---------------------------------------------------------------------------
  // Group table
  // ---------------------------------------------------------------------------
  // The read request is registered before it reaches the table, so the
  // table's decode starts from flops. A read never meets pending work (every
  // residual is written back first), so the write-back waits only for the
  // table access itself.
  logic                      read_request;
  logic     [   GROUP_W-1:0] request_group;
  logic                      ram_enable;
  logic                      ram_write;
  logic     [   GROUP_W-1:0] ram_address;
  logic     [   ENTRY_W-1:0] ram_write_data;
  logic     [   ENTRY_W-1:0] ram_read_data;
  logic     [NUM_GROUPS-1:0] written;
  logic                      dirty;
  logic     [   GROUP_W-1:0] update_group;
  aligned_t                  update_state;
  logic                      update_mark;
  logic                      write_back;
  logic                      step;
  logic                      apply;

  assign apply = residual_valid && !residual_skip;
  assign write_back = dirty && !read_request && !apply && !step;
  assign ram_enable = read_request || write_back;
  assign ram_write = !read_request;
  assign ram_address = read_request ? request_group : update_group;
  assign ram_write_data = {update_mark, exponent, update_state.value};
  // A residual that only reaches the global state leaves no write-back, so the
  // second step of its update holds the next group read as well.
  assign busy = dirty || step;

  cpd_ram_sp #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_write_data),
      .rdata(ram_read_data)
  );

  // ---------------------------------------------------------------------------
  // Global average, aligned once per data symbol
  // ---------------------------------------------------------------------------
  logic                   setup;
  logic                   global_valid;
  logic     [  EXP_W-1:0] global_exponent;
  logic     [NOISE_W-1:0] global_value;
  aligned_t               global_current;
  logic     [ WIDE_W-1:0] global_clip;
  logic     [ WIDE_W-1:0] global_sample;

  assign global_clip   = WIDE_W'(global_current.value) << GLOBAL_CLIP;
  assign global_sample = (WIDE_W'(residual) > global_clip) ? global_clip : WIDE_W'(residual);

  logic                   cp_valid;
  logic     [  EXP_W-1:0] cp_exponent;
  logic     [NOISE_W-1:0] cp_value;
  aligned_t               cp_current;
  logic     [ WIDE_W-1:0] cp_clip;
  logic     [ WIDE_W-1:0] cp_sample;

  assign cp_clip   = WIDE_W'(cp_current.value) << REFERENCE_CLIP;
  assign cp_sample = (WIDE_W'(residual) > cp_clip) ? cp_clip : WIDE_W'(residual);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup <= 1'b0;
    end else begin
      setup <= symbol_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Global average at the symbol start, for the fall of the group states
  // ---------------------------------------------------------------------------
  // The first residual of a symbol comes long after the alignment, so the
  // level is taken one clock later from the aligned register.
  logic   measure;
  logic   start_valid;
  level_t start_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      measure     <= 1'b0;
      start_valid <= 1'b0;
      start_level <= '0;
    end else begin
      measure <= setup && !preamble;
      if (measure) begin
        start_valid <= global_current.valid;
        start_level <= level_of(LEVEL_IN_W'(global_current.value));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running updates in two steps, difference then sum
  // ---------------------------------------------------------------------------
  // Residuals come at least six cells apart, so the second step always ends
  // before the next residual reads the state.
  logic        [NOISE_W-1:0] step_residual;
  aligned_t                  group_base;
  logic        [NOISE_W-1:0] group_previous;
  difference_t               group_delta;
  difference_t               global_delta;
  logic                      global_fresh;
  logic                      step_cp;
  logic                      global_skip;
  logic                      global_step;
  logic                      group_clamp;
  logic                      group_mark;
  logic        [NOISE_W-1:0] base_value;
  logic                      base_marked;
  difference_t               cp_delta;
  logic                      cp_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= 1'b0;
    end else begin
      step <= apply;
    end
  end

  // An empty group starts from the global value as it stands before the
  // residual, or from 0 while the global state is still being started.
  assign group_base  = update_state.valid ? update_state : global_current;
  assign base_value  = group_base.valid ? group_base.value : '0;
  assign base_marked = update_state.valid && update_mark;

  always_ff @(posedge clk) begin
    if (apply) begin
      step_residual <= residual;
      group_previous <= base_value;
      global_fresh <= !global_current.valid;
      step_cp <= residual_cp;
      global_skip <= residual_cp && cp_current.valid &&
                     WIDE_W'(residual) > (WIDE_W'(cp_current.value) << CP_OUTLIER_SHIFT);
      group_clamp <= residual_replaced && !base_marked && base_value > residual;
      group_mark <= (!residual_replaced && residual > base_value) ? residual_measured : base_marked;
      cp_fresh <= !cp_current.valid;
      cp_delta <= difference_t'({1'b0, cp_sample}) - difference_t'({1'b0, cp_current.value});
      group_delta <= difference_t'({1'b0, residual}) - difference_t'({1'b0, base_value});
      global_delta  <= difference_t'({1'b0, global_sample}) -
                       difference_t'({1'b0, global_current.value});
    end
  end

  // An empty global state holds the symbol's first two residuals and starts
  // from the median of three, so a tone on the first pilot after reset does not
  // become the level that every cell reads.
  logic [HELD_COUNT_W-1:0] held_count;
  logic [     NOISE_W-1:0] held         [GLOBAL_HELD];
  logic                    global_start;

  // A CP residual far above the CP reference carries a tone on its pilot and
  // stays out of the global state
  assign global_step  = step && !global_skip;
  assign global_start = global_fresh && held_count == HELD_COUNT_W'(GLOBAL_HELD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else if (setup && !preamble) begin
      held_count <= '0;
    end else if (global_step && global_fresh && held_count != HELD_COUNT_W'(GLOBAL_HELD)) begin
      held_count <= held_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (global_step && global_fresh && held_count != HELD_COUNT_W'(GLOBAL_HELD)) begin
      held[held_count[0]] <= step_residual;
    end
  end

  // The residuals right after the start move the state by a quarter
  logic [YOUNG_COUNT_W-1:0] young_count;
  logic [      NOISE_W-1:0] global_fast;
  logic [      NOISE_W-1:0] global_slow;
  logic [      NOISE_W-1:0] global_next;

  assign global_fast = average(global_current.value, global_delta, GLOBAL_YOUNG_SHIFT);
  assign global_slow = average(global_current.value, global_delta, GLOBAL_SHIFT);
  assign global_next = (young_count != '0) ? global_fast : global_slow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      young_count <= '0;
    end else if (global_step && global_start) begin
      young_count <= YOUNG_COUNT_W'(GLOBAL_YOUNG);
    end else if (global_step && !global_fresh && young_count != '0) begin
      young_count <= young_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_valid    <= 1'b0;
      global_exponent <= '0;
      global_value    <= '0;
      global_current  <= '0;
    end else if (setup && !preamble) begin
      global_current <= align(global_valid, global_exponent, global_value, exponent);
    end else if (global_step && (!global_fresh || global_start)) begin
      global_valid         <= 1'b1;
      global_exponent      <= exponent;
      global_current.valid <= 1'b1;
      if (global_fresh) begin
        global_value         <= median(held[0], held[1], step_residual);
        global_current.value <= median(held[0], held[1], step_residual);
      end else begin
        global_value         <= global_next;
        global_current.value <= global_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CP reference, a fast average of the CP residuals alone
  // ---------------------------------------------------------------------------
  // An empty reference starts from the median of three CP residuals as well
  logic [HELD_COUNT_W-1:0] cp_held_count;
  logic [     NOISE_W-1:0] cp_held       [GLOBAL_HELD];
  logic [     NOISE_W-1:0] cp_seed;
  logic                    cp_step;
  logic                    cp_start;

  assign cp_step  = step && step_cp;
  assign cp_start = cp_fresh && cp_held_count == HELD_COUNT_W'(GLOBAL_HELD);
  assign cp_seed  = median(cp_held[0], cp_held[1], step_residual);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cp_held_count <= '0;
    end else if (setup && !preamble) begin
      cp_held_count <= '0;
    end else if (cp_step && cp_fresh && cp_held_count != HELD_COUNT_W'(GLOBAL_HELD)) begin
      cp_held_count <= cp_held_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cp_step && cp_fresh && cp_held_count != HELD_COUNT_W'(GLOBAL_HELD)) begin
      cp_held[cp_held_count[0]] <= step_residual;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cp_valid    <= 1'b0;
      cp_exponent <= '0;
      cp_value    <= '0;
      cp_current  <= '0;
    end else if (setup && !preamble) begin
      cp_current <= align(cp_valid, cp_exponent, cp_value, exponent);
    end else if (cp_step && (!cp_fresh || cp_start)) begin
      cp_valid         <= 1'b1;
      cp_exponent      <= exponent;
      cp_current.valid <= 1'b1;
      if (cp_fresh) begin
        cp_value         <= cp_seed;
        cp_current.value <= cp_seed;
      end else begin
        cp_value         <= average(cp_current.value, cp_delta, REFERENCE_SHIFT);
        cp_current.value <= average(cp_current.value, cp_delta, REFERENCE_SHIFT);
      end
    end
  end

  // The residual unit compares a grid residual with this value one clock
  // before it is applied. Residuals come at least six cells apart, so every
  // earlier CP residual has then been added.
  assign reference_valid = cp_current.valid;
  assign reference       = cp_current.value;

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  // The descriptor register drives every unit of the core, so the table read
  // compares against targets registered here from it. They follow the new
  // exponent a clock after setup, long before the first group read.
  step_exponent_t step_exponent;

  always_ff @(posedge clk) begin
    for (int c = 0; c < STEP_CASES; c++) begin
      step_exponent[c] <= DELTA_W'(exponent) + DELTA_W'(c) - DELTA_W'(NOISE_ALIGN_LIMIT);
    end
  end

  logic                     read_stage2;
  logic                     read_stage3;
  logic                     read_stage4;
  logic                     read_written;
  aligned_t                 global_read;
  logic                     group_read_valid;
  aligned_t                 group_aligned;
  level_t                   read_level;
  level_t                   fall_margin;
  level_t                   fall;
  logic     [PRODUCT_W-1:0] group_product;
  logic     [  NOISE_W-1:0] group_scaled;
  logic                     group_lowered;

  assign group_aligned = align_entry(
      read_written, ram_read_data[ENTRY_W-2-:EXP_W], ram_read_data[NOISE_W-1:0], step_exponent
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_request <= 1'b0;
      read_stage2  <= 1'b0;
      read_stage3  <= 1'b0;
      read_stage4  <= 1'b0;
    end else begin
      read_request <= read;
      read_stage2  <= read_request;
      read_stage3  <= read_stage2;
      read_stage4  <= read_stage3;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      request_group <= read_group;
      global_read   <= global_current;
    end
    if (read_request) begin
      read_written <= written[request_group];
    end
  end

  // The macro's read data arrives late in its clock, so only the alignment
  // follows it into update_state, and the fall factor is applied a clock later
  // from that register.
  logic [FALL_FACTOR_W-1:0] factor;

  assign factor = FALL_FACTOR[fall[LEVEL_FRAC-1:0]];

  always_ff @(posedge clk) begin
    if (read_stage3) begin
      group_read_valid <= update_state.valid;
      group_product    <= PRODUCT_W'(update_state.value) * PRODUCT_W'(factor);
    end
  end

  // ---------------------------------------------------------------------------
  // Fall of the global average since the symbol start, sixteenths of an octave
  // ---------------------------------------------------------------------------
  assign read_level = level_of(LEVEL_IN_W'(global_read.value));
  assign fall_margin = read_level + level_t'(1 << LEVEL_FRAC);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fall <= '0;
    end else if (read_request) begin
      if (start_valid && global_read.valid && start_level > fall_margin) begin
        fall <= start_level - fall_margin;
      end else begin
        fall <= '0;
      end
    end
  end

  assign group_scaled = NOISE_W'(group_product >>
                                 (FALL_FACTOR_FRAC + int'(fall[LEVEL_W-1:LEVEL_FRAC])));
  assign group_lowered = group_read_valid && fall != '0;

  // The first read of a group also opens its running update, so each group
  // costs one read and one write per symbol.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written      <= '0;
      dirty        <= 1'b0;
      update_group <= '0;
      update_state <= '0;
      update_mark  <= 1'b0;
    end else begin
      if (read) begin
        update_group <= read_group;
      end
      if (read_stage2) begin
        update_state <= group_aligned;
        update_mark  <= group_aligned.valid && ram_read_data[ENTRY_W-1];
      end else if (read_stage4) begin
        update_state.value <= group_scaled;
      end else if (step) begin
        update_state.valid <= 1'b1;
        update_mark        <= group_mark;
        if (group_clamp) begin
          update_state.value <= step_residual;
        end else begin
          update_state.value <= average(group_previous, group_delta, GROUP_SHIFT);
        end
      end
      // A lowered group is written back even without residuals of its own
      if (apply || (read_stage4 && group_lowered)) begin
        dirty <= 1'b1;
      end else if (write_back) begin
        dirty                 <= 1'b0;
        written[update_group] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell value, the larger of the group and global averages
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_value <= '0;
    end else if (read_stage4) begin
      if (group_read_valid && (!global_read.valid || group_scaled >= global_read.value)) begin
        read_value <= (group_scaled == '0) ? NOISE_W'(1) : group_scaled;
      end else if (global_read.valid) begin
        read_value <= (global_read.value == '0) ? NOISE_W'(1) : global_read.value;
      end else begin
        read_value <= '0;
      end
    end
  end

endmodule
