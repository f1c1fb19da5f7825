// =============================================================================
// cpd_eq_fifo.sv : small flop FIFO for the equalizer output
// =============================================================================

module cpd_eq_fifo #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned WIDTH   = 64,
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

  assign pop_data = mem[read_ptr];

endmodule
