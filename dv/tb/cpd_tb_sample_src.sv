// =============================================================================
// cpd_tb_sample_src.sv : tuner sample source replaying a stimulus file
// =============================================================================

module cpd_tb_sample_src
  import cpd_pkg::*;
(
    input  logic            clk,
    output logic            in_valid,
    output logic [IN_W-1:0] in_i,
    output logic [IN_W-1:0] in_q
);

  localparam int unsigned SampleClocks = 4;

  int unsigned            errors = 0;
  logic        [IN_W-1:0] stimulus_i      [$];
  logic        [IN_W-1:0] stimulus_q      [$];
  int unsigned            break_at        [$];
  int unsigned            next_break = 0;

  bit                     running = 0;
  int unsigned            next_sample = 0;
  int unsigned            phase = 0;
  longint                 first_cycle = 0;
  longint                 end_cycle = 0;
  longint                 cycle = 0;
  int unsigned            countdown = 0;
  bit                     poke_pending = 0;

  initial begin
    in_valid = 1'b0;
    in_i = '0;
    in_q = '0;
  end

  function automatic void fail(string message);
    $display("FAIL t=%0d sample source: %s", $time, message);
    errors++;
  endfunction

  // Lines hold "III QQQ", 12-bit two's complement in hex
  task automatic load(string path);
    int          file;
    int          line_number = 0;
    string       line;
    int unsigned value_i;
    int unsigned value_q;

    stimulus_i.delete();
    break_at.delete();
    stimulus_q.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open stimulus %s", path));
      return;
    end
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(
              line, "%h %h", value_i, value_q
          ) != 2 || value_i > 12'hfff || value_q > 12'hfff) begin
        fail($sformatf("%s:%0d: bad sample line", path, line_number));
        continue;
      end
      stimulus_i.push_back(IN_W'(value_i));
      stimulus_q.push_back(IN_W'(value_q));
    end
    $fclose(file);
    $display("sample source: %0d samples from %s", stimulus_i.size(), path);
  endtask

  // Starts from the first sample at the next edge
  task automatic start();
    if (stimulus_i.size() == 0) fail("no stimulus loaded");
    next_sample = 0;
    next_break = 0;
    phase = 0;
    running = 1;
  endtask

  // Sample 0 is presented after exactly 'edges' more rising edges. Call it
  // after a falling edge, so that no edge of the current cycle is counted.
  task automatic start_after(int unsigned edges);
    if (stimulus_i.size() == 0) fail("no stimulus loaded");
    next_sample = 0;
    next_break = 0;
    phase = 0;
    countdown = edges;
  endtask

  // One strobe of random data at the next edge, for a transfer that must be
  // ignored. Call it after a falling edge.
  task automatic poke();
    poke_pending = 1;
  endtask

  task automatic stop();
    running = 0;
  endtask

  function automatic bit done();
    return !running && next_sample >= stimulus_i.size();
  endfunction

  // ---------------------------------------------------------------------------
  // One sample every four clocks, garbage in between
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_valid <= 1'b0;
    in_i <= IN_W'($urandom);
    in_q <= IN_W'($urandom);
    if (countdown != 0) begin
      countdown--;
      if (countdown == 0) running = 1;
    end
    if (poke_pending) begin
      in_valid <= 1'b1;
      poke_pending = 0;
    end
    if (running) begin
      if (phase == 0) begin
        if (next_sample == 0) first_cycle = cycle;
        in_valid <= 1'b1;
        in_i <= stimulus_i[next_sample];
        in_q <= stimulus_q[next_sample];
        if (next_break < break_at.size() && next_sample >= break_at[next_break]) begin
          cpd_dv_pkg::signal_breaks++;
          next_break++;
        end
        next_sample++;
        if (next_sample >= stimulus_i.size()) begin
          running   = 0;
          end_cycle = cycle;
        end
      end
      phase = (phase + 1) % SampleClocks;
    end
  end

endmodule
