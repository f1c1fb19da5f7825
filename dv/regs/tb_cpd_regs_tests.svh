// =============================================================================
// tb_cpd_regs_tests.svh : test cases of the register file testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
task automatic test_reset();
  logic [31:0] rdata;
  bit err;

  // first access in the first clock after the reset
  expect_reg('h000, 32'hC2D0_0100, "first access after reset");

  for (int i = 0; i < NumRegs; i++) begin
    int unsigned offset;
    offset = reg_map[i].offset;
    if (status_expect.exists(offset)) begin
      expect_reg(offset, status_expect[offset], reg_map[i].name);
    end else if (reg_map[i].access == ACC_ST) begin
      expect_reg(offset, status_word(3'(SEQ_IDLE), 1'b1, 1'b0, 1'b1, 1'b0, 1'b0),
                 reg_map[i].name);
    end else begin
      expect_reg(offset, reg_map[i].reset, reg_map[i].name);
    end
  end

  #1;
  check_cfg("after reset");
  if (dp_rst_n !== 1'b0 || irq !== 1'b0) begin
    fail("datapath reset or interrupt wrong after reset");
  end
  if (cfg_bus.seq_state !== SEQ_IDLE || cfg_bus.loops_open !== 1'b1) begin
    fail("sequencer not idle with open loops after reset");
  end

  // S0 is readable at once, with undefined contents
  apb(1'b0, S0Base + 4 * (S0_WORDS - 1), '0, 4'h0, rdata, err);
  if (err) begin
    fail("S0 read after reset got PSLVERR");
  end
endtask

// -----------------------------------------------------------------------------
// Read and write of every field
// -----------------------------------------------------------------------------
task automatic test_rw();
  logic [31:0] rdata;
  logic [31:0] previous;
  bit err;

  for (int i = 0; i < NumRegs; i++) begin
    int unsigned offset;
    offset = reg_map[i].offset;
    if (reg_map[i].access != ACC_RW) begin
      continue;
    end
    write_reg(offset, '1);
    expect_reg(offset, model[offset], {reg_map[i].name, " all ones"});
    write_reg(offset, '0);
    expect_reg(offset, model[offset], {reg_map[i].name, " all zeros"});
    repeat (12) begin
      write_reg(offset, $urandom, 4'($urandom));
      expect_reg(offset, model[offset], {reg_map[i].name, " strobed"});
    end
  end
  check_all_regs("after read and write");

  // every field to the units, static ones after a disable
  write_reg(OffCtrl, model[OffCtrl] & ~CtrlEnable);
  apply_static();
  idle(2);
  check_cfg("fields to units");

  for (int i = 0; i < NumRegs; i++) begin
    if (reg_map[i].access == ACC_RW && !reg_map[i].is_static) begin
      write_reg(reg_map[i].offset, $urandom);
      #1;
      check_cfg({reg_map[i].name, " to units"});
    end
  end

  // writes to read-only registers
  for (int i = 0; i < NumRegs; i++) begin
    int unsigned offset;
    offset = reg_map[i].offset;
    if (reg_map[i].access != ACC_RO) begin
      continue;
    end
    read_reg(offset, previous);
    expect_error(1'b1, offset, $urandom, {"write to ", reg_map[i].name});
    expect_reg(offset, previous, {reg_map[i].name, " after refused write"});
  end
  check_all_regs("after refused writes");
  #1;
  check_cfg("after refused writes");

  // the soft-reset bit reads 0
  write_reg(OffCtrl, (model[OffCtrl] & 32'h0000_00FF) | CtrlSoftReset, 4'h1);
  expect_reg(OffCtrl, model[OffCtrl], "CTRL after soft reset");
endtask

// -----------------------------------------------------------------------------
// PSLVERR cases
// -----------------------------------------------------------------------------
task automatic test_errors();
  int unsigned unmapped[] = '{
    'h018, 'h01C, 'h0A0, 'h0FC, 'h108, 'h10C, 'h11C, 'h16C, 'h17C, 'h198, 'h1BC, 'h1CC,
    'h1FC, 'h200, 'h0FFC, 'h1D50, 'h1FFC, 'h2000, 'h3FFC, 'h9200, 'hA000, 'hFFFC
  };
  int unsigned windows[] = '{'h4000, 'h7FFC, 'h8000, 'h8FFC, 'h9000, 'h91FC};
  logic [31:0] rdata;
  logic [31:0] saved;
  bit err;
  int unsigned word;

  foreach (unmapped[i]) begin
    expect_error(1'b0, unmapped[i], '0, "unmapped read");
    if (last_wait != 0) begin
      fail("unmapped access with wait states");
    end
    expect_error(1'b1, unmapped[i], $urandom, "unmapped write");
  end
  check_all_regs("after unmapped writes");

  // WINDOW_START range, on the value left after the strobe merge
  write_reg(OffWindowStart, 32'hFFF0_0000 | WindowStartMin);
  expect_reg(OffWindowStart, WindowStartMin, "WINDOW_START at its minimum, reserved bits set");
  write_reg(OffWindowStart, WindowStartMax);
  expect_reg(OffWindowStart, WindowStartMax, "WINDOW_START at its maximum");
  expect_error(1'b1, OffWindowStart, WindowStartMin - 1, "WINDOW_START below its minimum");
  expect_error(1'b1, OffWindowStart, WindowStartMax + 1, "WINDOW_START above its maximum");
  expect_error(1'b1, OffWindowStart, 32'h000F_FFFF, "WINDOW_START all ones");
  expect_error(1'b1, OffWindowStart, 32'h0000_0000, "WINDOW_START zero");
  apb(1'b1, OffWindowStart, 32'h0000_0051, 4'b0001, rdata, err);
  if (!err) begin
    fail("WINDOW_START low byte write above the maximum accepted");
  end
  expect_reg(OffWindowStart, WindowStartMax, "WINDOW_START after refused writes");
  write_reg(OffWindowStart, 32'h0000_0000, 4'b0100);
  expect_reg(OffWindowStart, 32'h0000_F250, "WINDOW_START after a legal strobed write");
  apb(1'b1, OffWindowStart, 32'h0000_0000, 4'b0010, rdata, err);
  if (!err) begin
    fail("WINDOW_START strobed write below the minimum accepted");
  end
  expect_reg(OffWindowStart, 32'h0000_F250, "WINDOW_START after a refused strobed write");
  apply_static();
  idle(2);
  check_cfg("WINDOW_START to units");

  // window writes, and window reads while the datapath is in reset
  window_latency = 3;
  foreach (windows[i]) begin
    expect_error(1'b1, windows[i], $urandom, "window write");
    expect_error(1'b0, windows[i], '0, "window read in datapath reset");
    if (last_wait != 0) begin
      fail("window read in datapath reset waited");
    end
  end

  // S0 write with the RC enable set: refused, word unchanged
  word = 17;
  apb(1'b1, S0Base + 4 * word, 32'h1234_5678, 4'hF, rdata, err);
  write_reg(OffCtrl, CtrlRcEnable);
  expect_error(1'b1, S0Base + 4 * word, 32'hDEAD_BEEF, "S0 write with RC enable");
  apb(1'b0, S0Base + 4 * word, '0, 4'h0, rdata, err);
  if (err || rdata !== 32'h1234_5678) begin
    fail($sformatf("S0 word changed by a refused write: 0x%08h", rdata));
  end

  // S0 write while the datapath runs: refused, reads still served
  write_reg(OffCtrl, CtrlEnable);
  idle(3);
  expect_error(1'b1, S0Base + 4 * word, 32'hDEAD_BEEF, "S0 write while running");
  apb(1'b0, S0Base + 4 * word, '0, 4'h0, rdata, err);
  if (err || rdata !== 32'h1234_5678) begin
    fail($sformatf("S0 read while running: 0x%08h err %0d", rdata, err));
  end

  // window reads answered after 1 to 8 clocks
  for (int latency = 1; latency <= WindowMaxWait; latency++) begin
    window_latency = latency;
    foreach (windows[i]) begin
      int unsigned addr;
      addr = windows[i] ^ (4 * $urandom_range(3));
      apb(1'b0, addr, '0, 4'h0, rdata, err);
      if (err || rdata !== window_expect(addr)) begin
        fail($sformatf("window 0x%04h latency %0d: read 0x%08h err %0d, expected 0x%08h", addr,
                       latency, rdata, err, window_expect(addr)));
      end
      if (last_wait != latency + 1) begin
        fail($sformatf("window latency %0d gave %0d wait states", latency, last_wait));
      end
    end
  end

  // window read never answered
  window_latency = 0;
  saved = 0;
  foreach (windows[i]) begin
    expect_error(1'b0, windows[i], '0, "window read time-out");
    if (last_wait != WindowMaxWait + 1) begin
      fail($sformatf("time-out after %0d wait states", last_wait));
    end
    saved = last_wait;
  end
  $display("FIGURE regs_window_timeout_wait_states %0d", saved);
  check_all_regs("after errors");
endtask

// -----------------------------------------------------------------------------
// Interrupt status, enable and sticky bits
// -----------------------------------------------------------------------------
task automatic test_irq();
  logic [31:0] rdata;
  int unsigned unit;
  logic [IRQ_W-1:0] enable;

  // every bit from every unit, masked
  for (int b = 0; b < IRQ_W; b++) begin
    for (int u = 0; u < NumUnits; u++) begin
      pulse(u, IRQ_W'(1) << b);
      expect_reg(OffIrqStatus, 32'(1) << b, $sformatf("status of event %0d from unit %0d", b, u));
      if (irq !== 1'b0) begin
        fail("interrupt while masked");
      end
      write_reg(OffIrqStatus, 32'(1) << b);
      expect_reg(OffIrqStatus, '0, "status after write 1 to clear");
    end
  end

  // masking and pending
  repeat (40) begin
    enable = IRQ_W'($urandom);
    write_reg(OffIrqEnable, 32'(enable));
    unit = $urandom_range(NumUnits - 1);
    pulse(unit, IRQ_W'($urandom));
    read_reg(OffIrqStatus, rdata);
    expect_reg(OffIrqPending, rdata & 32'(enable), "pending");
    if (irq !== |(rdata[IRQ_W-1:0] & enable)) begin
      fail($sformatf("irq %0d with status 0x%03h enable 0x%03h", irq, rdata, enable));
    end
    write_reg(OffIrqStatus, '1);
    idle(2);
    if (irq !== 1'b0) begin
      fail("interrupt after clearing every bit");
    end
  end

  // write-1-to-clear meeting a new event on the same bit
  write_reg(OffIrqEnable, '1);
  for (int b = 0; b < IRQ_W; b++) begin
    pulse(0, IRQ_W'(1) << b);
    fork
      write_reg(OffIrqStatus, 32'(1) << b);
      begin
        @(posedge clk);
        #(Skew);
        unit_events[3] = IRQ_W'(1) << b;
        @(posedge clk);
        #(Skew);
        unit_events[3] = '0;
      end
    join
    expect_reg(OffIrqStatus, 32'(1) << b, "event in the clearing clock");
    write_reg(OffIrqStatus, 32'(1) << b);
    expect_reg(OffIrqStatus, '0, "second clear");
  end

  // strobes select the bytes that clear
  pulse(1, '1);
  write_reg(OffIrqStatus, '1, 4'b0001);
  expect_reg(OffIrqStatus, 32'((1 << IRQ_W) - 1) & 32'hFFFF_FF00, "clear of the low byte");
  write_reg(OffIrqStatus, '1, 4'b0010);
  expect_reg(OffIrqStatus, '0, "clear of the second byte");

  // sticky error bits in STATUS
  pulse(0, IRQ_W'(1) << EV_INPUT_RATE);
  pulse(2, IRQ_W'(1) << EV_OVERRUN);
  expect_reg(OffStatus, status_word(3'(SEQ_IDLE), 1'b1, 1'b0, 1'b1, 1'b1, 1'b1), "sticky set");
  write_reg(OffStatus, 32'h0001_0000);
  expect_reg(OffStatus, status_word(3'(SEQ_IDLE), 1'b1, 1'b0, 1'b1, 1'b0, 1'b1), "sticky clear");
  fork
    write_reg(OffStatus, 32'h0002_0000);
    begin
      @(posedge clk);
      #(Skew);
      unit_events[8] = IRQ_W'(1) << EV_OVERRUN;
      @(posedge clk);
      #(Skew);
      unit_events[8] = '0;
    end
  join
  expect_reg(OffStatus, status_word(3'(SEQ_IDLE), 1'b1, 1'b0, 1'b1, 1'b0, 1'b1),
             "sticky event in the clearing clock");
  write_reg(OffStatus, '1);
  expect_reg(OffStatus, status_word(3'(SEQ_IDLE), 1'b1, 1'b0, 1'b1, 1'b0, 1'b0), "sticky idle");
  write_reg(OffIrqStatus, '1);
endtask

// -----------------------------------------------------------------------------
// Event counters
// -----------------------------------------------------------------------------
task automatic test_counters();
  int unsigned expected [6];
  logic [IRQ_W-1:0] bits;

  foreach (expected[e]) expected[e] = 0;

  // events from random units, several units in one clock count once
  repeat (400) begin
    bits = IRQ_W'($urandom);
    #(Skew);
    unit_events[0] = bits;
    for (int u = 1; u < NumUnits; u++) begin
      unit_events[u] = ($urandom_range(2) == 0) ? bits : IRQ_W'($urandom) & bits;
    end
    @(posedge clk);
    #(Skew);
    foreach (unit_events[u]) unit_events[u] = '0;
    for (int e = 0; e < 6; e++) begin
      expected[e] += bits[e];
    end
    if ($urandom_range(3) == 0) begin
      idle($urandom_range(3));
    end
  end
  for (int e = 0; e < 6; e++) begin
    expect_reg(OffCountFirst + 4 * e, expected[e], $sformatf("counter %0d", e));
  end
  $display("FIGURE regs_counted_events %0d", expected[0] + expected[1] + expected[2]
           + expected[3] + expected[4] + expected[5]);

  // any write clears, whatever its data and strobes
  for (int e = 0; e < 6; e++) begin
    write_reg(OffCountFirst + 4 * e, $urandom, 4'($urandom));
    expect_reg(OffCountFirst + 4 * e, '0, $sformatf("counter %0d cleared", e));
  end

  // a clear in the clock of an event wins
  for (int e = 0; e < 6; e++) begin
    pulse(5, IRQ_W'(1) << e);
    fork
      write_reg(OffCountFirst + 4 * e, '0);
      begin
        @(posedge clk);
        #(Skew);
        unit_events[7] = IRQ_W'(1) << e;
        @(posedge clk);
        #(Skew);
        unit_events[7] = '0;
      end
    join
    expect_reg(OffCountFirst + 4 * e, '0, $sformatf("counter %0d clear meeting an event", e));
    pulse(7, IRQ_W'(1) << e);
    expect_reg(OffCountFirst + 4 * e, 1, $sformatf("counter %0d after the clear", e));
  end

  // saturation, from a count loaded by force three events below the top
  #(Skew);
  force u_dut.count_q[EV_CLIP] = 32'hFFFF_FFFC;
  @(posedge clk);
  #(Skew);
  release u_dut.count_q[EV_CLIP];
  expect_reg(OffCountFirst + 4 * EV_CLIP, 32'hFFFF_FFFC, "counter loaded by force");
  repeat (5) pulse(1, IRQ_W'(1) << EV_CLIP);
  expect_reg(OffCountFirst + 4 * EV_CLIP, 32'hFFFF_FFFF, "counter saturated");
endtask

// -----------------------------------------------------------------------------
// S0 table against both readers
// -----------------------------------------------------------------------------
task automatic s0_random_op();
  logic [31:0] rdata;
  logic [31:0] wdata;
  logic [3:0] strb;
  int unsigned word;
  bit err;
  word  = $urandom_range(S0_WORDS - 1);
  wdata = $urandom;
  strb  = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom);
  case ($urandom_range(3))
    0, 1: begin
      apb(1'b1, S0Base + 4 * word, wdata, strb, rdata, err);
      if (err) begin
        fail("S0 write refused");
      end
    end
    2: begin
      apb(1'b0, S0Base + 4 * word, '0, 4'h0, rdata, err);
      if (err || (s0_known[word] && rdata !== s0_model[word])) begin
        fail($sformatf("S0 word %0d read 0x%08h, expected 0x%08h", word, rdata, s0_model[word]));
      end
    end
    default: expect_reg('h068, model['h068], "register between S0 accesses");
  endcase
endtask

task automatic test_s0();
  logic [31:0] rdata;
  bit err;

  // load and read back with no reader
  for (int w = 0; w < S0_WORDS; w++) begin
    apb(1'b1, S0Base + 4 * w, $urandom, 4'hF, rdata, err);
    if (err) begin
      fail("S0 load refused");
    end
  end
  for (int w = 0; w < S0_WORDS; w++) begin
    apb(1'b0, S0Base + 4 * w, '0, 4'h0, rdata, err);
    if (err || rdata !== s0_model[w]) begin
      fail($sformatf("S0 word %0d read 0x%08h, expected 0x%08h", w, rdata, s0_model[w]));
    end
  end
  repeat (300) s0_random_op();
  $display("FIGURE regs_s0_apb_wait_no_reader %0d", s0_max_wait);

  // both readers at their full rate
  s0_max_wait = 0;
  readers_on  = 1'b1;
  repeat (6000) begin
    s0_random_op();
    if ($urandom_range(3) == 0) begin
      idle($urandom_range(2));
    end
  end
  readers_on = 1'b0;
  idle(2 * ReaderPeriod);

  $display("FIGURE regs_s0_apb_accesses %0d", s0_apb_count);
  $display("FIGURE regs_s0_apb_max_wait %0d", s0_max_wait);
  $display("FIGURE regs_s0_reader_reads %0d", reader_reads[0] + reader_reads[1]);
  $display("FIGURE regs_s0_reader_same_word_reads %0d", reader_either[0] + reader_either[1]);
  if (s0_max_wait > S0MaxWait) begin
    fail($sformatf("S0 access waited %0d clocks", s0_max_wait));
  end
  if (reader_reads[0] < 500 || reader_reads[1] < 500) begin
    fail("readers made too few reads");
  end
endtask

// -----------------------------------------------------------------------------
// Soft reset in mid-traffic
// -----------------------------------------------------------------------------
task automatic random_traffic(int unsigned count);
  logic [31:0] rdata;
  bit err;
  repeat (count) begin
    int unsigned pick;
    pick = $urandom_range(4);
    case (pick)
      0: write_reg('h064, $urandom);
      1: expect_reg('h080, model['h080], "traffic read");
      2: begin
        int unsigned addr;
        addr = 'h4000 + 4 * $urandom_range(4095);
        apb(1'b0, addr, '0, 4'h0, rdata, err);

        // refused when the datapath was in reset in the setup clock
        if (err != !(dp_rise_cycle >= 0 && dp_rise_cycle <= last_access_cycle - last_wait - 1
                     && dp_fall_cycle < dp_rise_cycle)) begin
          fail($sformatf("window read in traffic: PSLVERR %0d", err));
        end
        if (!err && rdata !== window_expect(addr)) begin
          fail("window read in traffic: data");
        end
      end
      3: begin
        int unsigned word;
        word = $urandom_range(S0_WORDS - 1);
        apb(1'b0, S0Base + 4 * word, '0, 4'h0, rdata, err);
        if (err || (s0_known[word] && rdata !== s0_model[word])) begin
          fail("S0 read in traffic");
        end
      end
      default: write_reg('h07C, $urandom, 4'($urandom));
    endcase
  end
endtask

task automatic test_soft_reset();
  longint c;
  logic [31:0] counts [6];
  logic [31:0] rdata;
  bit err;

  // load part of S0 while disabled
  for (int w = 0; w < 64; w++) begin
    apb(1'b1, S0Base + 4 * w, $urandom, 4'hF, rdata, err);
  end

  // release: the datapath runs from the second clock after the access
  write_reg('h008, 32'd1234);
  write_reg(OffCtrl, CtrlManual | CtrlEnable);
  c = last_access_cycle;
  apply_static();
  idle(3);
  if (dp_rise_cycle != c + 2) begin
    fail($sformatf("enable: datapath released in clock %0d, expected %0d", dp_rise_cycle, c + 2));
  end
  #1;
  check_cfg("enabled");
  if (cfg_bus.seq_state !== SEQ_LOCKED || cfg_bus.loops_open !== 1'b1) begin
    fail("manual mode not locked with open loops");
  end
  expect_reg(OffStatus, status_word(3'(SEQ_LOCKED), 1'b1, 1'b1, 1'b0, 1'b0, 1'b0), "running");

  // events and counters that must survive
  write_reg(OffIrqEnable, 32'h0000_0055);
  pulse(4, IRQ_W'(12'h03F));
  pulse(6, IRQ_W'(12'h005));
  for (int e = 0; e < 6; e++) begin
    read_reg(OffCountFirst + 4 * e, counts[e]);
  end

  // soft reset between other accesses
  window_latency = 3;
  random_traffic(30);
  write_reg(OffCtrl, model[OffCtrl] | CtrlSoftReset);
  c = last_access_cycle;
  random_traffic(30);
  if (dp_fall_cycle != c + 1 || dp_rise_cycle != c + 1 + SoftClocks) begin
    fail($sformatf("soft reset: datapath reset from %0d to %0d, expected %0d to %0d",
                   dp_fall_cycle, dp_rise_cycle - 1, c + 1, c + SoftClocks));
  end
  $display("FIGURE regs_soft_reset_clocks %0d", dp_rise_cycle - dp_fall_cycle);

  // accesses in the first clock after the soft reset ends
  write_reg(OffCtrl, model[OffCtrl] | CtrlSoftReset);
  c = last_access_cycle;
  idle(SoftClocks);
  read_reg('h008, rdata);
  if (last_access_cycle != c + SoftClocks + 2 || rdata !== 32'd1234) begin
    fail($sformatf("first read after soft reset: 0x%08h in clock %0d", rdata, last_access_cycle));
  end
  write_reg(OffCtrl, model[OffCtrl] | CtrlSoftReset);
  c = last_access_cycle;
  idle(SoftClocks);
  apb(1'b0, 'h8010, '0, 4'h0, rdata, err);
  if (err || rdata !== window_expect('h8010)) begin
    fail("first window read after soft reset");
  end
  if (dp_rise_cycle != c + 1 + SoftClocks) begin
    fail("soft reset length");
  end

  // a second soft reset during the first restarts the count
  write_reg(OffCtrl, model[OffCtrl] | CtrlSoftReset);
  write_reg(OffCtrl, model[OffCtrl] | CtrlSoftReset);
  c = last_access_cycle;
  idle(SoftClocks + 2);
  if (dp_rise_cycle != c + 1 + SoftClocks) begin
    fail("retriggered soft reset length");
  end

  // nothing else was touched
  check_all_regs("after soft resets");
  for (int e = 0; e < 6; e++) begin
    expect_reg(OffCountFirst + 4 * e, counts[e], "counter after soft reset");
  end
  expect_reg(OffIrqStatus, 32'h0000_003F, "interrupt status after soft reset");
  if (irq !== 1'b1) begin
    fail("interrupt lost by soft reset");
  end
  for (int w = 0; w < 64; w++) begin
    apb(1'b0, S0Base + 4 * w, '0, 4'h0, rdata, err);
    if (err || rdata !== s0_model[w]) begin
      fail("S0 changed by soft reset");
    end
  end
  #1;
  check_cfg("after soft resets");
  if (cfg_bus.seq_state !== SEQ_LOCKED) begin
    fail("sequencer not locked after soft reset");
  end

  // disable: reset from the next clock
  write_reg(OffCtrl, model[OffCtrl] & ~CtrlEnable);
  c = last_access_cycle;
  idle(2);
  if (dp_fall_cycle != c + 1) begin
    fail($sformatf("disable: datapath reset from clock %0d, expected %0d", dp_fall_cycle, c + 1));
  end

  // soft reset while disabled leaves the datapath in reset
  write_reg(OffCtrl, model[OffCtrl] | CtrlSoftReset);
  idle(SoftClocks + 4);
  if (dp_rst_n !== 1'b0 || cfg_bus.seq_state !== SEQ_IDLE) begin
    fail("soft reset released a disabled datapath");
  end
endtask

// -----------------------------------------------------------------------------
// Hard reset in mid-traffic
// -----------------------------------------------------------------------------
task automatic load_nonreset_state(bit run);
  logic [31:0] rdata;
  bit err;
  for (int i = 0; i < NumRegs; i++) begin
    if (reg_map[i].access == ACC_RW && reg_map[i].offset != OffCtrl) begin
      write_reg(reg_map[i].offset, $urandom);
    end
  end
  write_reg(OffIrqEnable, '1);
  pulse(2, '1);
  pulse(0, IRQ_W'(1) << EV_INPUT_RATE);
  apb(1'b1, S0Base, $urandom, 4'hF, rdata, err);
  if (run) begin
    write_reg(OffCtrl, CtrlEnable | CtrlManual);
    idle(3);
  end
endtask

task automatic check_reset_state(string what);
  for (int i = 0; i < NumRegs; i++) begin
    int unsigned offset;
    offset = reg_map[i].offset;
    if (status_expect.exists(offset)) begin
      continue;
    end
    if (reg_map[i].access == ACC_ST) begin
      expect_reg(offset, status_word(3'(SEQ_IDLE), 1'b1, 1'b0, 1'b1, 1'b0, 1'b0), what);
    end else begin
      expect_reg(offset, reg_map[i].reset, {what, " ", reg_map[i].name});
    end
  end
  #1;
  check_cfg(what);
  if (dp_rst_n !== 1'b0 || irq !== 1'b0 || cfg_bus.seq_state !== SEQ_IDLE) begin
    fail({what, ": datapath, interrupt or sequencer not in reset state"});
  end
endtask

// Start an access by hand and reset the block after a number of clocks
task automatic reset_in_access(bit run, bit write, int unsigned addr, logic [3:0] strb,
                               int unsigned clocks, string what);
  logic [31:0] rdata;
  longint c;
  load_nonreset_state(run);
  #(Skew);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = APB_ADDR_W'(addr);
  pwdata  = $urandom;
  pstrb   = write ? strb : 4'h0;
  if (clocks == 0) begin
    rst_n = 1'b0;
  end else begin
    @(posedge clk);
    #(Skew);
    penable = 1'b1;
    repeat (clocks - 1) @(posedge clk);
    #(Skew);
    rst_n = 1'b0;
  end
  @(posedge clk);
  #(Skew);
  psel    = 1'b0;
  penable = 1'b0;
  repeat (2) begin
    @(posedge clk);
    if (pready !== 1'b0) begin
      fail({what, ": PREADY during reset"});
    end
  end
  c = cycle;
  #(Skew);
  rst_n = 1'b1;
  foreach (reg_map[i]) begin
    model[reg_map[i].offset]   = reg_map[i].reset;
    applied[reg_map[i].offset] = reg_map[i].reset;
  end

  // the first clock after the reset already takes an access
  read_reg('h068, rdata);
  if (rdata !== reg_map[find_reg("MAN_STEP")].reset || last_access_cycle != c + 2) begin
    fail($sformatf("%s: first read after reset 0x%08h in clock %0d", what, rdata,
                   last_access_cycle));
  end
  check_reset_state(what);
endtask

task automatic test_hard_reset();
  logic [31:0] rdata;
  bit err;

  // between accesses
  window_latency = 3;
  load_nonreset_state(1'b1);
  random_traffic(10);
  hard_reset(3);
  check_reset_state("reset between accesses");

  // in a setup clock, in the access clock of a register write, in an S0
  // read-modify-write and while a read window waits
  reset_in_access(1'b1, 1'b1, 'h068, 4'hF, 0, "reset in setup");
  reset_in_access(1'b1, 1'b1, 'h068, 4'hF, 1, "reset in access");
  reset_in_access(1'b0, 1'b1, S0Base + 8, 4'h3, 2, "reset in S0 write");
  window_latency = 0;
  reset_in_access(1'b1, 1'b0, 'h4100, 4'h0, 4, "reset in window read");

  // S0 still answers after a reset in mid-access
  apb(1'b0, S0Base + 8, '0, 4'h0, rdata, err);
  if (err) begin
    fail("S0 read after reset");
  end
endtask

// -----------------------------------------------------------------------------
// Static fields and the sequencer
// -----------------------------------------------------------------------------
task automatic write_static_random(logic [31:0] ctrl_bits);
  for (int i = 0; i < NumRegs; i++) begin
    if (reg_map[i].is_static && reg_map[i].offset != OffCtrl) begin
      write_reg(reg_map[i].offset, $urandom);
    end
  end
  write_reg(OffCtrl, ctrl_bits);
endtask

task automatic check_notch_stat(string what);
  expect_reg(OffNotchStat, 32'(notch_active()), {what, " NOTCH_STAT"});
endtask

task automatic test_static();
  // configuration A, enabled in the same write as the mode bits
  write_static_random(32'h0000_0000);
  write_reg(OffCtrl, CtrlEnable | CtrlManual | 32'h0000_0140);
  apply_static();
  idle(3);
  #1;
  check_cfg("configuration A");
  check_notch_stat("configuration A");

  // configuration B while running: read back at once, units keep A
  write_static_random(CtrlEnable | 32'h0000_01A0);
  check_all_regs("configuration B read back");
  repeat (20) begin
    idle($urandom_range(20));
    #1;
    check_cfg("configuration B held back");
  end
  check_notch_stat("configuration B held back");

  // dynamic fields reach the units in the clock after the access
  for (int i = 0; i < NumRegs; i++) begin
    if (reg_map[i].access == ACC_RW && !reg_map[i].is_static && reg_map[i].offset != OffCtrl)
    begin
      write_reg(reg_map[i].offset, $urandom);
      #1;
      check_cfg({reg_map[i].name, " while running"});
    end
  end
  write_reg(OffCtrl, model[OffCtrl] | CtrlRcEnable);
  #1;
  check_cfg("RC enable while running");
  write_reg(OffCtrl, model[OffCtrl] & ~CtrlRcEnable);

  // a soft reset takes B, automatic mode goes to AGC
  write_reg(OffCtrl, model[OffCtrl] | CtrlSoftReset);
  apply_static();
  idle(SoftClocks + 2);
  #1;
  check_cfg("configuration B after soft reset");
  check_notch_stat("configuration B after soft reset");
  if (cfg_bus.seq_state !== SEQ_AGC || cfg_bus.loops_open !== 1'b1) begin
    fail("automatic mode not in AGC with open loops");
  end
  expect_reg(OffStatus, status_word(3'(SEQ_AGC), 1'b1, 1'b1, 1'b0, 1'b0, 1'b0), "AGC status");

  // disable, change, enable
  write_reg(OffCtrl, 32'h0000_0000);
  idle(2);
  write_static_random(32'h0000_0010);
  apply_static();
  idle(2);
  #1;
  check_cfg("configuration C in reset");
  write_reg(OffCtrl, model[OffCtrl] | CtrlEnable);
  idle(3);
  #1;
  check_cfg("configuration C running");
  check_notch_stat("configuration C running");
  if (cfg_bus.seq_state !== SEQ_LOCKED) begin
    fail("manual mode not locked");
  end

  // every notch enabled: single carrier, reversed by one, wide, reversed, equal ends at 0
  write_reg(OffCtrl, 32'h0000_0000);
  idle(2);
  write_reg('h014, 32'h0000_00FF);
  for (int n = 0; n < NUM_NOTCH; n++) begin
    logic [19:0] start;
    logic [19:0] stop;
    start = 20'($urandom);
    unique case (n % 4)
      0: stop = start;
      1: stop = start - 20'd1;
      2: stop = (start == '1) ? start : start + 20'($urandom_range(1, 400));
      default: stop = 20'($urandom_range(0, 1000));
    endcase
    if (n == 7) begin
      start = '0;
      stop  = '0;
    end
    write_reg('h020 + 8 * n, 32'(start));
    write_reg('h024 + 8 * n, 32'(stop));
  end
  apply_static();
  idle(2);
  #1;
  check_cfg("notch ends in reset");
  check_notch_stat("notch ends in reset");
  write_reg(OffCtrl, CtrlEnable | CtrlManual);
  apply_static();
  idle(3);
  #1;
  check_cfg("notch ends running");
  check_notch_stat("notch ends running");
  if (notch_active() == '1 || notch_active() == '0) begin
    fail("directed notches did not give a mix of active and reversed ones");
  end
endtask
