// =============================================================================
// cpd_fft_pkg.sv : FFT engine constants and index mapping
// =============================================================================

package cpd_fft_pkg;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned BUFFERS = 3;
  localparam int unsigned BUF_W = 2;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_DEPTH = FFT_N / BANKS;
  localparam int unsigned BANK_AW = 10;
  localparam int unsigned WORD_W = 2 * FFT_W;
  localparam int unsigned STAGES = 6;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned BFLY_COUNT = FFT_N / 4;
  localparam int unsigned BFLY_W = 10;

  // CIR slot, stages 1 to 5 on positions 0 to 1023
  localparam int unsigned CIR_N = 1024;
  localparam int unsigned CIR_LOG2 = 10;
  localparam int unsigned CIR_FIRST_STAGE = 1;
  localparam int unsigned CIR_BFLY_COUNT = CIR_N / 4;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  localparam int unsigned SHIFT_W = 2;
  localparam int unsigned LEFT_W = 3;
  localparam int unsigned LEFT_MAX = 7;  // first-stage normalization, bits
  localparam int unsigned SUM_W = FFT_W + 2;  // butterfly output, four 18-bit parts
  localparam int unsigned TW_W = 18;  // twiddle, one at 2^TW_FRAC
  localparam int unsigned TW_FRAC = 17;
  localparam int unsigned TW_PIECE_W = 6;  // twiddle bits in each unsigned partial product
  localparam int unsigned TW_EXP_W = 12;  // twiddle exponent e of W^e
  localparam int unsigned PEAK_W = FFT_W;
  localparam int unsigned INPUT_SHIFT = 2;  // 16-bit sample into the 18-bit word

  // Stage input limits per unit of 2^shift. 4 * 23170 * (|w_r| + |w_i|) stays
  // below 2^34 - 2^16 for every twiddle in the table, and the last stage has no
  // twiddle, so no stage output overflows the 18-bit word.
  localparam int unsigned STAGE_LIMIT = 23170;
  localparam int unsigned LAST_LIMIT = 32767;

  typedef logic [BANK_AW-1:0] bank_addr_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [BANKS-1:0][BANK_AW-1:0] bank_addr_vec_t;
  typedef logic [BANKS-1:0][WORD_W-1:0] word_vec_t;

  // Result buffer state
  typedef enum logic [1:0] {
    RES_IDLE  = 2'd0,
    RES_BUSY  = 2'd1,
    RES_HELD  = 2'd2,
    RES_DRAIN = 2'd3
  } result_state_e;

  // CIR slot phase
  typedef enum logic [1:0] {
    CIR_IDLE   = 2'd0,
    CIR_LOAD   = 2'd1,
    CIR_XFORM  = 2'd2,
    CIR_STREAM = 2'd3
  } cir_state_e;

  // ---------------------------------------------------------------------------
  // Index mapping
  // ---------------------------------------------------------------------------

  // Bank of position n is the sum of its base-4 digits modulo 4
  function automatic logic [1:0] bank_of(input logic [FFT_LOG2-1:0] position);
    logic [1:0] sum;
    sum = '0;
    for (int d = 0; d < FFT_LOG2 / 2; d++) begin
      sum = sum + position[2*d+:2];
    end
    return sum;
  endfunction

  // The transform leaves bin m at the base-4 digit reversal of m
  function automatic logic [FFT_LOG2-1:0] digit_reverse(input logic [FFT_LOG2-1:0] bin);
    logic [FFT_LOG2-1:0] position;
    for (int d = 0; d < FFT_LOG2 / 2; d++) begin
      position[2*d+:2] = bin[FFT_LOG2-2-2*d+:2];
    end
    return position;
  endfunction

  // The CIR leaves bin m at the reversal of its five base-4 digits
  function automatic logic [CIR_LOG2-1:0] cir_digit_reverse(input logic [CIR_LOG2-1:0] bin);
    logic [CIR_LOG2-1:0] position;
    for (int d = 0; d < CIR_LOG2 / 2; d++) begin
      position[2*d+:2] = bin[CIR_LOG2-2-2*d+:2];
    end
    return position;
  endfunction

  // Block-floating shift, the least that keeps the peak within the limit
  function automatic logic [SHIFT_W-1:0] shift_of(input logic [PEAK_W-1:0] peak, input logic last);
    logic [PEAK_W+1:0] limit;
    limit = last ? (PEAK_W + 2)'(LAST_LIMIT) : (PEAK_W + 2)'(STAGE_LIMIT);
    if ((PEAK_W + 2)'(peak) <= limit) begin
      return 2'd0;
    end else if ((PEAK_W + 2)'(peak) <= limit << 1) begin
      return 2'd1;
    end else if ((PEAK_W + 2)'(peak) <= limit << 2) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // First-stage left shift, the most that keeps a small input within the limit
  function automatic logic [LEFT_W-1:0] left_of(input logic [PEAK_W-1:0] peak);
    logic [LEFT_W-1:0] amount;
    amount = '0;
    for (int bits = 1; bits <= int'(LEFT_MAX); bits++) begin
      if ((PEAK_W + LEFT_MAX)'(peak) << bits <= (PEAK_W + LEFT_MAX)'(STAGE_LIMIT)) begin
        amount = LEFT_W'(bits);
      end
    end
    return amount;
  endfunction

endpackage
