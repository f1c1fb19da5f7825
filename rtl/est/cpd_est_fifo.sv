// =============================================================================
// cpd_est_fifo.sv : small flop FIFO of the estimator
// =============================================================================

module cpd_est_fifo #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned WIDTH   = 64,
    parameter  bit          OUT_REG = 1'b0,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr] <= push_data;
    end
  end

  // Head entry, from a register when OUT_REG is set. The register follows the
  // entry at the read pointer at every clock, so the output is the same.
  if (OUT_REG) begin : g_head_reg
    logic [WIDTH-1:0] head;
    logic [PTR_W-1:0] next_ptr;

    assign next_ptr = (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;

    always_ff @(posedge clk) begin
      if (push && (count == '0 || (pop && count == COUNT_W'(1)))) begin
        head <= push_data;
      end else if (pop) begin
        head <= mem[next_ptr];
      end
    end

    assign pop_data = head;
  end else begin : g_head_mux
    assign pop_data = mem[read_ptr];
  end

endmodule
