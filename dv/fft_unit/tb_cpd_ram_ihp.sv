// =============================================================================
// tb_cpd_ram_ihp.sv : FFT bank on the IHP macro models against an array
// =============================================================================

module tb_cpd_ram_ihp;

  localparam int unsigned Depth = 1024;
  localparam int unsigned Width = 36;
  localparam int unsigned Accesses = 20000;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  logic                            enable;
  logic                            write;
  logic        [$clog2(Depth)-1:0] addr;
  logic        [        Width-1:0] wdata;
  logic        [        Width-1:0] rdata;
  logic        [        Width-1:0] expected  [Depth];
  logic        [        Width-1:0] last_read;
  int unsigned                     errors;
  int unsigned                     reads;

  cpd_ram_ihp #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_dut (
      .clk  (clk),
      .en   (enable),
      .we   (write),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  task automatic access (input logic do_write, input int unsigned where);
    @(negedge clk);
    enable = 1'b1;
    write  = do_write;
    addr   = where[$clog2(Depth)-1:0];
    wdata  = {$urandom, $urandom};
    if (do_write) begin
      expected[addr] = wdata;
    end else begin
      last_read = expected[addr];
    end
    @(negedge clk);
    enable = 1'b0;
    wdata  = {$urandom, $urandom};
    if (!do_write) begin
      reads++;
      if (rdata !== last_read) begin
        errors++;
        if (errors < 10) $display("FAIL word %0d read %h, written %h", where, rdata, last_read);
      end
    end
  endtask

  // Read data must hold through idle clocks and writes until the next read
  initial begin
    errors = 0;
    reads  = 0;
    enable = 1'b0;
    write  = 1'b0;
    addr   = '0;
    wdata  = '0;
    for (int a = 0; a < Depth; a++) access (1'b1, a);
    for (int a = 0; a < Depth; a++) access (1'b0, a);
    for (int k = 0; k < Accesses; k++) begin
      access (1'($urandom_range(1)), $urandom_range(Depth - 1));
      if (k % 7 == 0) begin
        logic [Width-1:0] held;
        held = rdata;
        access (1'b1, $urandom_range(Depth - 1));
        if (rdata !== held) begin
          errors++;
          $display("FAIL read data changed by a write");
        end
      end
    end
    $display("%0d reads, %0d errors", reads, errors);
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
