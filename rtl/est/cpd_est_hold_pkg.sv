// =============================================================================
// cpd_est_hold_pkg.sv : symbol timeline sizes and records
// =============================================================================

package cpd_est_hold_pkg;
  import cpd_pkg::*;

  localparam int unsigned HOLD_SLOTS = 3;  // held data symbols
  localparam int unsigned HOLD_SLOT_WORDS = SPAN_CELLS / 2;
  localparam int unsigned HOLD_WORDS = HOLD_SLOTS * HOLD_SLOT_WORDS;
  localparam int unsigned HOLD_ADDR_W = $clog2(HOLD_WORDS);
  localparam int unsigned HOLD_WIDE_W = 64;  // macro part of a buffer or history word
  localparam int unsigned HOLD_CARRIERS = SPAN_CELLS / DX_1_64;  // grid carriers in the span
  localparam int unsigned HOLD_DX_W = 5;  // phase within Dx, 0 to 23
  localparam int unsigned HOLD_POS_W = 3;  // timeline position, saturating at Dy
  localparam int unsigned HOLD_COUNT_W = 2;  // held symbols, 0 to 3
  localparam int unsigned HOLD_SLOT_W = 2;
  localparam int unsigned HOLD_FIFO_DEPTH = 16;
  localparam int unsigned HOLD_STAGES = 11;  // timeline pipeline
  localparam int unsigned HOLD_IDLE_W = 17;  // idle clocks before a flush, 2^17
  localparam int unsigned HOLD_FLUSHED_W = 8;

  // Emitted cell between the pipeline and the output join
  typedef struct packed {
    fft_sample_t i;
    fft_sample_t q;
    span_t       span;
    logic        pilot_valid;
    est_sample_t pilot_i;
    est_sample_t pilot_q;
  } hold_cell_t;

endpackage
