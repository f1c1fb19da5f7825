// =============================================================================
// cpd_tb_axis_sink.sv : AXI4-Stream sink with backpressure and cell log
// =============================================================================

module cpd_tb_axis_sink (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tvalid,
    output logic        tready,
    input  logic [31:0] tdata,
    input  logic [47:0] tuser,
    input  logic        tlast
);

  localparam int unsigned ReadyRandom = 0;
  localparam int unsigned ReadyLow = 1;
  localparam int unsigned ReadyHigh = 2;

  int unsigned mode = ReadyRandom;
  int unsigned ready_pct = 100;
  int unsigned stall_after = 0;  // beats before the one long stall, 0 for none
  int unsigned stall_cycles = 0;
  int unsigned stall_left = 0;
  bit          stall_done = 0;

  longint      cycle = 0;
  longint      first_beat_cycle = 0;
  longint      first_valid_cycle = 0;  // first data cell with a nonzero weight
  int          stall_seq = -1;  // symbol whose first beat starts the stall, -1 for none
  longint      last_beat_cycle = 0;
  int unsigned beats = 0;
  int          log_file = 0;

  initial tready = 1'b0;

  function automatic logic [15:0] tag_seq(logic [47:0] tags);
    return tags[43:28];
  endfunction

  task automatic open_log(string path);
    log_file = $fopen(path, "w");
    if (log_file == 0) $display("FAIL axis sink: cannot open %s", path);
  endtask

  task automatic close_log();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endtask

  task automatic ready_random();
    mode = ReadyRandom;
  endtask

  task automatic ready_low();
    mode = ReadyLow;
  endtask

  task automatic ready_high();
    mode = ReadyHigh;
  endtask

  // Marker lines split the log into runs at each reset
  task automatic mark(string text);
    if (log_file != 0) $fdisplay(log_file, "R %s %0d", text, beats);
  endtask

  // ---------------------------------------------------------------------------
  // Ready pattern
  // ---------------------------------------------------------------------------
  always @(posedge clk) cycle <= cycle + 1;

  // TREADY moves on the falling edge, so a mode set after a rising edge holds
  // from the next rising edge on.
  always @(negedge clk) begin
    if (stall_seq >= 0 && !stall_done && tvalid === 1'b1 &&
        tag_seq(tuser) == stall_seq[15:0]) begin
      stall_done = 1;
      stall_left = stall_cycles;
      $display("axis sink: TREADY low for %0d clocks from symbol %0d", stall_cycles, stall_seq);
    end
    if (stall_after != 0 && !stall_done && beats >= stall_after) begin
      stall_done = 1;
      stall_left = stall_cycles;
      $display("axis sink: TREADY low for %0d clocks from beat %0d", stall_cycles, beats);
    end

    if (stall_left != 0) begin
      tready <= 1'b0;
      stall_left--;
    end else begin
      case (mode)
        ReadyLow:  tready <= 1'b0;
        ReadyHigh: tready <= 1'b1;
        default:   tready <= ($urandom_range(99) < ready_pct);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Beat log
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && tvalid === 1'b1 && tready === 1'b1) begin
      if (beats == 0) first_beat_cycle = cycle;
      if (first_valid_cycle == 0 && !tuser[44] && tuser[7:0] != 0) first_valid_cycle = cycle;
      beats++;
      last_beat_cycle = cycle;
      if (log_file != 0) $fdisplay(log_file, "%08h %012h %0d", tdata, tuser, tlast);
    end
  end

endmodule
