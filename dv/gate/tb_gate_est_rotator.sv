// =============================================================================
// tb_gate_est_rotator.sv : rotator netlist against its RTL
// =============================================================================

module tb_gate_est_rotator;
  import cpd_pkg::*;

  localparam int unsigned PIPELINE = 4;
  localparam int unsigned SHOWN_ERRORS = 10;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // RTL and netlist side by side
  // ---------------------------------------------------------------------------
  logic                    en;
  est_sample_t             in_i;
  est_sample_t             in_q;
  phase_t                  phase;
  est_sample_t             rtl_i;
  est_sample_t             rtl_q;
  logic        [EST_W-1:0] gate_i;
  logic        [EST_W-1:0] gate_q;

  cpd_est_rotator u_rtl (
      .clk  (clk),
      .en   (en),
      .in_i (in_i),
      .in_q (in_q),
      .phase(phase),
      .out_i(rtl_i),
      .out_q(rtl_q)
  );

  cpd_est_rotator_gate u_gate (
      .clk  (clk),
      .en   (en),
      .in_i (in_i),
      .in_q (in_q),
      .phase(phase),
      .out_i(gate_i),
      .out_q(gate_q)
  );

  // ---------------------------------------------------------------------------
  // Random stimulus, compare every clock
  // ---------------------------------------------------------------------------
  int unsigned cycles = 200_000;
  int unsigned enable_percent = 75;
  int unsigned loaded = 0;
  int unsigned compared = 0;
  int unsigned errors = 0;

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("enable=%d", enable_percent));
    en    = 1'b0;
    in_i  = '0;
    in_q  = '0;
    phase = '0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (en) begin
        loaded++;
      end
      #1;

      // Outputs hold stimulus once every stage has been loaded
      if (loaded >= PIPELINE) begin
        compared++;
        if (rtl_i !== gate_i || rtl_q !== gate_q) begin
          errors++;
          if (errors <= SHOWN_ERRORS) begin
            $display("cycle %0d: RTL (%05h, %05h) netlist (%05h, %05h)", cycle, rtl_i, rtl_q,
                     gate_i, gate_q);
          end
        end
      end

      en    = ($urandom_range(99) < enable_percent);
      in_i  = est_sample_t'($urandom);
      in_q  = est_sample_t'($urandom);
      phase = phase_t'($urandom);
    end

    $display("FIGURE gate_est_rotator_mismatches %0d of %0d", errors, compared);
    if (errors == 0 && compared > 0) begin
      $display("TEST PASS gate_est_rotator: %0d clocks equal", compared);
    end else begin
      $display("FAIL gate_est_rotator: %0d of %0d clocks differ", errors, compared);
    end
    $finish;
  end

endmodule
