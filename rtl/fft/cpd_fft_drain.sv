// =============================================================================
// cpd_fft_drain.sv : span-order result drain with output FIFO
// =============================================================================

module cpd_fft_drain
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Released symbol
    input logic      start,
    input sym_desc_t start_desc,

    // Result reads, data back two clocks after the request
    output logic  read_req,
    output bin_t  read_bin,
    input  logic  read_valid,
    input  word_t read_data,

    // Cells
    cpd_cell_if.src cells,
    output logic    done
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam span_t LAST_SPAN = span_t'(SPAN_CELLS - 1);
  localparam bin_t SPAN_TO_BIN = bin_t'(FFT_N - SPAN_HALF);

  logic                    active;
  span_t                   read_span;
  logic                    read_left;
  span_t                   pop_span;
  logic      [COUNT_W-1:0] credit_used;
  sym_desc_t               desc_q;

  logic      [ WORD_W-1:0] fifo        [DEPTH];
  logic      [  PTR_W-1:0] write_ptr;
  logic      [  PTR_W-1:0] read_ptr;
  logic      [COUNT_W-1:0] fill;
  logic                    pop;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // Credits cover the reads in flight as well as the FIFO, so a read is only
  // issued when its data has a place to land.
  assign read_req = active && read_left && credit_used < COUNT_W'(DEPTH);
  assign read_bin = bin_t'(read_span) + SPAN_TO_BIN;
  assign pop      = cells.valid && cells.ready;
  assign done     = pop && cells.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      read_span   <= '0;
      read_left   <= 1'b0;
      pop_span    <= '0;
      credit_used <= '0;
    end else begin
      if (start) begin
        active    <= 1'b1;
        read_span <= '0;
        read_left <= 1'b1;
        pop_span  <= '0;
      end else begin
        if (read_req) begin
          read_span <= read_span + 1'b1;
          if (read_span == LAST_SPAN) begin
            read_left <= 1'b0;
          end
        end
        if (pop) begin
          pop_span <= pop_span + 1'b1;
          if (cells.last) begin
            active <= 1'b0;
          end
        end
      end
      credit_used <= credit_used + COUNT_W'(read_req) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      desc_q <= start_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      fill      <= '0;
    end else begin
      if (read_valid) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      fill <= fill + COUNT_W'(read_valid) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      fifo[write_ptr] <= read_data;
    end
  end

  assign cells.valid = fill != '0;
  assign cells.i     = fifo[read_ptr][WORD_W-1-:FFT_W];
  assign cells.q     = fifo[read_ptr][FFT_W-1:0];
  assign cells.span  = pop_span;
  assign cells.first = pop_span == '0;
  assign cells.last  = pop_span == LAST_SPAN;
  assign cells.desc  = desc_q;

endmodule
