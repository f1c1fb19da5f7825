// =============================================================================
// cpd_fft_cir.sv : CIR slot grid intake and impulse response stream
// =============================================================================

module cpd_fft_cir
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot control
    input logic slot_free,
    input logic abort,

    // Grid writes into the scratch buffer
    output logic             load_write,
    output logic       [1:0] load_bank,
    output bank_addr_t       load_addr,
    output word_t            load_data,

    // Transform
    output logic              xform_start,
    output logic [PEAK_W-1:0] xform_peak,
    input  logic              xform_done,
    input  logic [ EXP_W-1:0] xform_exponent,

    // Result reads, data back two clocks after the request
    output logic             read_req,
    output logic       [1:0] read_bank,
    output bank_addr_t       read_addr,
    input  word_t            read_data,

    output logic [CIR_SKIP_W-1:0] skip_count,

    cpd_cir_if.fft cir
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam logic [CIR_LOG2-1:0] LAST_POSITION = CIR_LOG2'(CIR_N - 1);
  localparam logic [CIR_SKIP_W-1:0] SKIP_MAX = '1;

  cir_state_e state;

  typedef logic [CIR_LOG2-1:0] position_t;

  function automatic logic [PEAK_W-1:0] magnitude(input fft_sample_t value);
    return value[FFT_W-1] ? PEAK_W'(-value) : PEAK_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Grid intake
  // ---------------------------------------------------------------------------
  logic                   grid_beat;
  logic                   in_grid;
  position_t              grid_position;
  logic                   take;
  logic                   skip_new;
  logic                   load_beat;
  logic                   load_end;
  logic                   load_error;
  logic                   abandon;
  logic                   pop;
  logic      [PEAK_W-1:0] value_peak;
  logic      [PEAK_W-1:0] magnitude_i;
  logic      [PEAK_W-1:0] magnitude_q;

  assign grid_beat   = cir.grid_valid && cir.grid_ready;
  assign take        = grid_beat && !in_grid && slot_free && state == CIR_IDLE;
  assign skip_new    = grid_beat && !in_grid && !take;
  assign load_beat   = grid_beat && (take || state == CIR_LOAD) && !abort;
  assign load_end    = load_beat && cir.grid_last && grid_position == LAST_POSITION;
  assign load_error  = load_beat && (cir.grid_last != (grid_position == LAST_POSITION));

  // A stream whose last bin leaves in the abort clock is complete
  assign abandon     = abort && state != CIR_IDLE && !(state == CIR_STREAM && pop && cir.cir_last);

  assign magnitude_i = magnitude(cir.grid_i);
  assign magnitude_q = magnitude(cir.grid_q);
  assign value_peak  = (magnitude_i > magnitude_q) ? magnitude_i : magnitude_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cir.grid_ready <= 1'b0;
      in_grid        <= 1'b0;
      grid_position  <= '0;
      load_write     <= 1'b0;
      xform_start    <= 1'b0;
    end else begin
      cir.grid_ready <= 1'b1;
      load_write     <= load_beat && !load_error;
      xform_start    <= load_end;
      if (grid_beat) begin
        in_grid       <= !cir.grid_last;
        grid_position <= cir.grid_last ? '0 : grid_position + 1'b1;
      end
    end
  end

  // Real and imaginary parts are exchanged on the way in and on the way out,
  // which turns the forward transform into the inverse one.
  always_ff @(posedge clk) begin
    load_bank <= bank_of(FFT_LOG2'(grid_position));
    load_addr <= bank_addr_t'(grid_position >> 2);
    load_data <= {cir.grid_q, cir.grid_i};
    if (take) begin
      xform_peak <= value_peak;
    end else if (load_beat && value_peak > xform_peak) begin
      xform_peak <= value_peak;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= CIR_IDLE;
    end else begin
      unique case (state)
        CIR_IDLE: begin
          if (take && !load_error) begin
            state <= CIR_LOAD;
          end
        end
        CIR_LOAD: begin
          if (load_end) begin
            state <= CIR_XFORM;
          end else if (load_error) begin
            state <= CIR_IDLE;
          end
        end
        CIR_XFORM: begin
          if (xform_done) begin
            state <= CIR_STREAM;
          end
        end
        CIR_STREAM: begin
          if (pop && cir.cir_last) begin
            state <= CIR_IDLE;
          end
        end
        default: state <= CIR_IDLE;
      endcase
    end
  end

  // A new grid and an abandoned one can both be lost in the same clock. The
  // saturated sums are formed from the count alone, so the late grid handshake
  // only selects one of them.
  logic                  skip_lost;
  logic [CIR_SKIP_W:0]   skip_plus_one;
  logic [CIR_SKIP_W:0]   skip_plus_two;
  logic [CIR_SKIP_W-1:0] skip_one;
  logic [CIR_SKIP_W-1:0] skip_two;

  assign skip_lost     = abandon || load_error;
  assign skip_plus_one = (CIR_SKIP_W + 1)'(skip_count) + (CIR_SKIP_W + 1)'(1);
  assign skip_plus_two = (CIR_SKIP_W + 1)'(skip_count) + (CIR_SKIP_W + 1)'(2);
  assign skip_one      = skip_plus_one[CIR_SKIP_W] ? SKIP_MAX : skip_plus_one[CIR_SKIP_W-1:0];
  assign skip_two      = skip_plus_two[CIR_SKIP_W] ? SKIP_MAX : skip_plus_two[CIR_SKIP_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_count    <= '0;
      cir.cir_abort <= 1'b0;
    end else begin
      if (skip_new && skip_lost) begin
        skip_count <= skip_two;
      end else if (skip_new || skip_lost) begin
        skip_count <= skip_one;
      end
      cir.cir_abort <= abandon && state == CIR_STREAM;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream reads
  // ---------------------------------------------------------------------------
  // Credits cover the reads in flight and the FIFO, as in the drain. A read in
  // the abort clock is discarded by the reset of the pending flags. The abort
  // is left out of the request because it is formed from the drain's last
  // handshake, which would carry the estimator's ready to the RAM address.
  logic                    read_left;
  position_t               read_bin;
  position_t               read_position;
  position_t               pop_bin;
  logic      [COUNT_W-1:0] credit_used;
  logic                    pending_q;
  logic                    pending_qq;
  logic      [  EXP_W-1:0] exponent_q;

  assign read_req = state == CIR_STREAM && read_left && credit_used < COUNT_W'(DEPTH);
  assign read_position = cir_digit_reverse(read_bin);
  assign read_bank = bank_of(FFT_LOG2'(read_position));
  assign read_addr = bank_addr_t'(read_position >> 2);
  assign pop = cir.cir_valid && cir.cir_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      read_left   <= 1'b0;
      read_bin    <= '0;
      pop_bin     <= '0;
      credit_used <= '0;
      pending_q   <= 1'b0;
      pending_qq  <= 1'b0;
    end else begin
      pending_q   <= read_req;
      pending_qq  <= pending_q;
      credit_used <= credit_used + COUNT_W'(read_req) - COUNT_W'(pop);
      if (state == CIR_XFORM && xform_done) begin
        read_left <= 1'b1;
        read_bin  <= '0;
        pop_bin   <= '0;
      end else begin
        if (read_req) begin
          read_bin <= read_bin + 1'b1;
          if (read_bin == LAST_POSITION) begin
            read_left <= 1'b0;
          end
        end
        if (pop) begin
          pop_bin <= pop_bin + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == CIR_XFORM && xform_done) begin
      exponent_q <= xform_exponent;
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  logic [ WORD_W-1:0] fifo      [DEPTH];
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] fill;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      fill      <= '0;
    end else begin
      if (pending_qq) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      fill <= fill + COUNT_W'(pending_qq) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pending_qq) begin
      fifo[write_ptr] <= read_data;
    end
  end

  assign cir.cir_valid    = fill != '0;
  assign cir.cir_i        = fifo[read_ptr][FFT_W-1:0];
  assign cir.cir_q        = fifo[read_ptr][WORD_W-1-:FFT_W];
  assign cir.cir_bin      = pop_bin;
  assign cir.cir_last     = pop_bin == LAST_POSITION;
  assign cir.cir_exponent = exponent_q;

endmodule
