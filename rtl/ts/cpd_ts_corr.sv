// =============================================================================
// cpd_ts_corr.sv : guard correlation sums over a 4096-sample delay
// =============================================================================

module cpd_ts_corr
  import cpd_pkg::*;
#(
    localparam int unsigned POS_W    = 13,
    localparam int unsigned CORR_W   = 23,
    localparam int unsigned ENERGY_W = 23
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        sample_valid,
    input  elem_sample_t                sample_i,
    input  elem_sample_t                sample_q,
    // one result per guard length, Ng = 64 first
    output logic                        sum_valid,
    output logic                        sum_gi128,
    output logic signed  [  CORR_W-1:0] sum_re,
    output logic signed  [  CORR_W-1:0] sum_im,
    output logic         [ENERGY_W-1:0] sum_energy,
    output logic         [   POS_W-1:0] sum_position,
    output logic                        sum_window_end
);

  // ---------------------------------------------------------------------------
  // Widths and geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned SMALL_W = 8;
  localparam int unsigned SHIFT = ELEM_W - SMALL_W;
  localparam int unsigned ADDR_W = FFT_LOG2;
  localparam int unsigned PROD_W = 2 * SMALL_W + 1;
  localparam int unsigned POWER_W = 2 * SMALL_W + 1;
  localparam int unsigned HISTORY = NG_1_64;
  localparam int unsigned SHORT_TAP = NG_1_128;

  localparam logic [POS_W-1:0] NS_64 = POS_W'(FFT_N + NG_1_64);
  localparam logic [POS_W-1:0] NS_128 = POS_W'(FFT_N + NG_1_128);

  typedef logic signed [SMALL_W-1:0] small_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
    logic [POWER_W-1:0]       energy;
  } term_t;

  // ---------------------------------------------------------------------------
  // Sample counters
  // ---------------------------------------------------------------------------
  logic [ADDR_W-1:0] address;
  logic              filled;
  logic [ POS_W-1:0] position_64;
  logic [ POS_W-1:0] position_128;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address      <= '0;
      filled       <= 1'b0;
      position_64  <= '0;
      position_128 <= '0;
    end else if (sample_valid) begin
      address      <= address + 1'b1;
      filled       <= filled || (address == '1);
      position_64  <= (position_64 == NS_64 - 1'b1) ? '0 : position_64 + 1'b1;
      position_128 <= (position_128 == NS_128 - 1'b1) ? '0 : position_128 + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Eight-bit samples
  // ---------------------------------------------------------------------------
  function automatic small_t shorten(input elem_sample_t value);
    logic signed [ELEM_W:0] rounded;
    rounded = ($signed({value[ELEM_W-1], value}) + $signed((ELEM_W + 1)'(1 << (SHIFT - 1)))) >>>
        SHIFT;
    if (rounded > $signed((ELEM_W + 1)'(2 ** (SMALL_W - 1) - 1))) begin
      return small_t'(2 ** (SMALL_W - 1) - 1);
    end
    return small_t'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------

  // The oldest sample is read on the strobe and overwritten by the newest on
  // the next clock, so the single port sees one read and one write per sample.
  logic                   read_stage;
  logic                   read_filled;
  small_t                 new_i;
  small_t                 new_q;
  logic   [    POS_W-1:0] stamp_64;
  logic   [    POS_W-1:0] stamp_128;
  logic   [   ADDR_W-1:0] write_address;
  logic   [2*SMALL_W-1:0] old_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage <= 1'b0;
    end else begin
      read_stage <= sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      new_i         <= shorten(sample_i);
      new_q         <= shorten(sample_q);
      read_filled   <= filled;
      stamp_64      <= position_64;
      stamp_128     <= position_128;
      write_address <= address;
    end
  end

  cpd_ram_sp #(
      .DEPTH(FFT_N),
      .WIDTH(2 * SMALL_W)
  ) u_delay (
      .clk  (clk),
      .en   (sample_valid || read_stage),
      .we   (read_stage),
      .addr (read_stage ? write_address : address),
      .wdata({new_i, new_q}),
      .rdata(old_sample)
  );

  // ---------------------------------------------------------------------------
  // Product and energy terms
  // ---------------------------------------------------------------------------

  // The macro's read data is registered before the products because its
  // clock-to-output leaves too little of the period for an 8x8 multiply.
  logic                 delay_stage;
  logic [2*SMALL_W-1:0] old_sample_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_stage <= 1'b0;
    end else begin
      delay_stage <= read_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (read_stage) begin
      old_sample_q <= old_sample;
    end
  end

  // Terms stay zero until the delay line holds 4096 real samples, so the
  // history is flushed with zeros before the running sums start.
  logic signed [PROD_W-1:0] wide_new_i;
  logic signed [PROD_W-1:0] wide_new_q;
  logic signed [PROD_W-1:0] wide_old_i;
  logic signed [PROD_W-1:0] wide_old_q;
  logic                     term_stage;
  term_t                    term;
  logic                     term_filled;

  assign wide_new_i = PROD_W'(new_i);
  assign wide_new_q = PROD_W'(new_q);
  assign wide_old_i = PROD_W'(small_t'(old_sample_q[2*SMALL_W-1:SMALL_W]));
  assign wide_old_q = PROD_W'(small_t'(old_sample_q[SMALL_W-1:0]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_stage <= 1'b0;
    end else begin
      term_stage <= delay_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (delay_stage) begin
      term_filled <= read_filled;
      if (read_filled) begin
        term.re <= wide_new_i * wide_old_i + wide_new_q * wide_old_q;
        term.im <= wide_new_q * wide_old_i - wide_new_i * wide_old_q;
        term.energy <= POWER_W'(wide_new_i * wide_new_i + wide_new_q * wide_new_q)
                     + POWER_W'(wide_old_i * wide_old_i + wide_old_q * wide_old_q);
      end else begin
        term <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums
  // ---------------------------------------------------------------------------
  term_t history[HISTORY];

  always_ff @(posedge clk) begin
    if (term_stage) begin
      history[0] <= term;
      for (int tap = 1; tap < HISTORY; tap++) begin
        history[tap] <= history[tap-1];
      end
    end
  end

  logic signed [  CORR_W-1:0] long_re;
  logic signed [  CORR_W-1:0] long_im;
  logic        [ENERGY_W-1:0] long_energy;
  logic signed [  CORR_W-1:0] short_re;
  logic signed [  CORR_W-1:0] short_im;
  logic        [ENERGY_W-1:0] short_energy;
  term_t                      long_out;
  term_t                      short_out;

  assign long_out  = history[HISTORY-1];
  assign short_out = history[SHORT_TAP-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_re      <= '0;
      long_im      <= '0;
      long_energy  <= '0;
      short_re     <= '0;
      short_im     <= '0;
      short_energy <= '0;
    end else if (term_stage && term_filled) begin
      long_re      <= long_re + CORR_W'(term.re) - CORR_W'(long_out.re);
      long_im      <= long_im + CORR_W'(term.im) - CORR_W'(long_out.im);
      long_energy  <= long_energy + ENERGY_W'(term.energy) - ENERGY_W'(long_out.energy);
      short_re     <= short_re + CORR_W'(term.re) - CORR_W'(short_out.re);
      short_im     <= short_im + CORR_W'(term.im) - CORR_W'(short_out.im);
      short_energy <= short_energy + ENERGY_W'(term.energy) - ENERGY_W'(short_out.energy);
    end
  end

  // ---------------------------------------------------------------------------
  // Result sequence
  // ---------------------------------------------------------------------------

  // The Ng = 64 sums leave on the clock after the update and the Ng = 32 sums
  // on the clock after that. Both are gone before the next strobe can change
  // the sums.
  logic             sum_stage;
  logic             long_turn;
  logic [POS_W-1:0] sum_stamp_64;
  logic [POS_W-1:0] sum_stamp_128;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_stage <= 1'b0;
      long_turn <= 1'b0;
    end else begin
      sum_stage <= term_stage && term_filled;
      long_turn <= sum_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (term_stage) begin
      sum_stamp_64  <= stamp_64;
      sum_stamp_128 <= stamp_128;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= sum_stage || long_turn;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_stage) begin
      sum_gi128      <= 1'b0;
      sum_re         <= long_re;
      sum_im         <= long_im;
      sum_energy     <= long_energy;
      sum_position   <= sum_stamp_64;
      sum_window_end <= (sum_stamp_64 == NS_64 - 1'b1);
    end else if (long_turn) begin
      sum_gi128      <= 1'b1;
      sum_re         <= short_re;
      sum_im         <= short_im;
      sum_energy     <= short_energy;
      sum_position   <= sum_stamp_128;
      sum_window_end <= (sum_stamp_128 == NS_128 - 1'b1);
    end
  end

endmodule
