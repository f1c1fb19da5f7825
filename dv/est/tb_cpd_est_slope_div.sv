// =============================================================================
// tb_cpd_est_slope_div.sv : short-segment slope divider against a dump
// =============================================================================

module tb_cpd_est_slope_div;
  import cpd_pkg::*;
  import cpd_est_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOPE_W = PHASE_W + DIST_W + RECIP_FRAC - 4;
  localparam int unsigned RANDOM_CASES = 2000;
  localparam int unsigned TIMEOUT_CLOCKS = 100;
  localparam int unsigned LARGEST_DISTANCE = 255;

  // ---------------------------------------------------------------------------
  // Clock, reset and device
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  phase_t angle = '0;
  pos_t distance = '0;
  logic done;
  logic signed [SLOPE_W-1:0] slope;
  int dump;
  int errors = 0;

  always #5 clk = ~clk;

  cpd_est_slope_div #(
      .SLOPE_W(SLOPE_W)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .angle   (angle),
      .distance(distance),
      .done    (done),
      .slope   (slope)
  );

  // ---------------------------------------------------------------------------
  // One division
  // ---------------------------------------------------------------------------
  task automatic divide(input int phase_value, input int carriers);
    int clocks;
    @(negedge clk);
    angle    = phase_t'(phase_value);
    distance = pos_t'(carriers);
    start    = 1'b1;
    @(negedge clk);
    start = 1'b0;
    angle = '0;
    distance = '0;
    clocks = 0;
    while (!done && clocks < TIMEOUT_CLOCKS) begin
      @(negedge clk);
      clocks++;
    end
    if (!done) begin
      errors++;
      $display("FAIL no result for angle %0d distance %0d", phase_value, carriers);
    end
    $fwrite(dump, "DIV %0d %0d %0d %0d\n", phase_value, carriers, slope, clocks);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    dump = $fopen("slope_div_dump.txt", "w");
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Corners of both operands
    for (int a = 0; a < 6; a++) begin
      int corner_angle[6] = '{-32768, -32767, -1, 0, 1, 32767};
      int corner_distance[7] = '{-5, 0, 1, 2, 47, 190, LARGEST_DISTANCE};
      for (int d = 0; d < 7; d++) begin
        divide(corner_angle[a], corner_distance[d]);
      end
    end

    // Random operands over the range a short segment can give
    for (int n = 0; n < RANDOM_CASES; n++) begin
      divide($signed(16'($urandom)), int'($urandom_range(1, LARGEST_DISTANCE)));
    end

    $fclose(dump);
    if (errors == 0) $display("TEST PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
