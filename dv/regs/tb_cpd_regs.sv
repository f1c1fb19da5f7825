// =============================================================================
// tb_cpd_regs.sv : register file and S0 port testbench
// =============================================================================

module tb_cpd_regs;
  import cpd_pkg::*;

  `include "regs_map.svh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfPeriod = 6836;  // ps, default time unit
  localparam int unsigned ResetClocks = 8;
  localparam int unsigned WatchdogClocks = 2_000_000;
  localparam int unsigned NumUnits = 9;
  localparam int unsigned ReaderPeriod = 32;
  localparam int unsigned S0Latency = 2;
  localparam int unsigned WindowMaxWait = 8;
  localparam int unsigned SoftClocks = 4;
  localparam int unsigned S0Base = 'h1000;
  localparam int unsigned S0MaxWait = 5;
  localparam int unsigned Skew = 1;  // drive delay after a clock edge
  localparam int unsigned WindowStartMin = 96;
  localparam int unsigned WindowStartMax = 1_045_072;

  localparam int unsigned OffCtrl = 'h004;
  localparam int unsigned OffWindowStart = 'h008;
  localparam int unsigned OffStatus = 'h100;
  localparam int unsigned OffNotchStat = 'h104;
  localparam int unsigned OffCountFirst = 'h180;
  localparam int unsigned OffIrqStatus = 'h1C0;
  localparam int unsigned OffIrqEnable = 'h1C4;
  localparam int unsigned OffIrqPending = 'h1C8;

  localparam logic [31:0] CtrlEnable = 32'h0000_0001;
  localparam logic [31:0] CtrlSoftReset = 32'h0000_0002;
  localparam logic [31:0] CtrlManual = 32'h0000_0010;
  localparam logic [31:0] CtrlRcEnable = 32'h0000_1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic [ INST_ID_W-1:0] inst_id;
  logic                  irq;
  logic                  dp_rst_n;

  always #(HalfPeriod) clk = ~clk;

  cpd_cfg_if cfg_bus ();
  cpd_s0_if s0_arrive ();
  cpd_s0_if s0_emit ();
  cpd_rdwin_if rdwin ();

  cpd_regs u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .inst_id   (inst_id),
      .irq       (irq),
      .dp_rst_n  (dp_rst_n),
      .elem_valid(1'b0),
      .boundary  (1'b0),
      .cfg_bus   (cfg_bus),
      .s0_arrive (s0_arrive),
      .s0_emit   (s0_emit),
      .rdwin     (rdwin)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string                   test_name;
  int unsigned             errors;
  longint                  cycle;

  // register model, keyed by byte offset
  logic        [     31:0] model             [int unsigned];
  logic        [     31:0] applied           [int unsigned];

  // S0 model
  logic        [     31:0] s0_model          [S0_WORDS];
  bit                      s0_known          [S0_WORDS];
  bit                      s0_pending;
  int unsigned             s0_pending_word;
  logic        [     31:0] s0_pending_data;
  bit                      s0_pending_known;
  int unsigned             s0_max_wait;
  int unsigned             s0_apb_count;

  // APB results
  int unsigned             last_wait;
  longint                  last_access_cycle;

  // events and status driven into the DUT
  logic        [IRQ_W-1:0] unit_events       [NumUnits];

  // S0 readers
  bit                      readers_on;
  int unsigned             reader_reads      [       2];
  int unsigned             reader_either     [       2];

  // read-window responder
  int unsigned             window_latency;
  int unsigned             window_count;
  logic        [     31:0] window_data;

  // datapath reset edges
  longint                  dp_fall_cycle;
  longint                  dp_rise_cycle;
  logic                    dp_prev;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    $display("FAIL [%0d] %s", cycle, msg);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic int find_reg(string name);
    for (int i = 0; i < NumRegs; i++) begin
      if (reg_map[i].name == name) begin
        return i;
      end
    end
    $fatal(1, "no register %s", name);
    return -1;
  endfunction

  function automatic logic [31:0] window_answer(logic [1:0] space, logic [11:0] addr);
    return {4'hC, 2'b00, space, 12'h5A3, addr} ^ {addr, 20'h0};
  endfunction

  // Expected PRDATA of a window read, from the APB address
  function automatic logic [31:0] window_expect(int unsigned addr);
    if (addr >= 'h4000 && addr <= 'h7FFF) begin
      return window_answer(2'd0, 12'((addr - 'h4000) >> 2));
    end else if (addr >= 'h8000 && addr <= 'h8FFF) begin
      return window_answer(2'd1, 12'((addr - 'h8000) >> 2));
    end
    return window_answer(2'd2, 12'((addr - 'h9000) >> 2));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogClocks) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Datapath reset edges, as cycle numbers of the first cycle at the new level
  always @(posedge clk) begin
    dp_prev <= dp_rst_n;
    if (dp_prev === 1'b1 && dp_rst_n === 1'b0) begin
      dp_fall_cycle = cycle;
    end
    if (dp_prev === 1'b0 && dp_rst_n === 1'b1) begin
      dp_rise_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // APB bus-functional model
  // ---------------------------------------------------------------------------

  // Called in the first picoseconds of a clock, returns in those of the clock
  // after the access, so calls run back to back. Signals are driven by blocking
  // assignments a little after the edge, because Verilator can misorder two
  // nonblocking writes of one signal from successive task calls.
  task automatic apb(input bit write, input int unsigned addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    bit is_s0;
    int unsigned word;
    is_s0 = (addr >= S0Base) && (addr < S0Base + 4 * S0_WORDS);
    word  = (addr - S0Base) >> 2;
    #(Skew);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = write ? wdata : $urandom;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    if (is_s0 && write) begin
      s0_pending       = 1'b1;
      s0_pending_word  = word;
      s0_pending_known = s0_known[word] || (strb == 4'hF);
      s0_pending_data  = (s0_model[word] & ~strobe_mask(strb)) | (wdata & strobe_mask(strb));
    end
    @(posedge clk);
    #(Skew);
    penable   = 1'b1;
    last_wait = 0;
    forever begin
      @(posedge clk);
      if (pready) begin
        break;
      end
      last_wait++;
    end
    rdata             = prdata;
    err               = pslverr;
    last_access_cycle = cycle;
    #(Skew);
    psel    = 1'b0;
    penable = 1'b0;
    if (is_s0) begin
      s0_apb_count++;
      if (last_wait > s0_max_wait) begin
        s0_max_wait = last_wait;
      end
      if (write && !err) begin
        s0_model[word] = s0_pending_data;
        s0_known[word] = s0_pending_known;
      end
      s0_pending = 1'b0;
    end
  endtask

  task automatic idle(int unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Register model update for an accepted write, from the datasheet rules
  function automatic void model_write(int unsigned offset, logic [31:0] wdata, logic [3:0] strb);
    int i;
    logic [31:0] bytes;
    bytes = strobe_mask(strb);
    for (i = 0; i < NumRegs; i++) begin
      if (reg_map[i].offset == offset) begin
        break;
      end
    end
    if (i == NumRegs) begin
      return;
    end
    case (reg_map[i].access)
      ACC_RW: begin
        model[offset] = (model[offset] & ~(reg_map[i].mask & bytes))
                      | (wdata & reg_map[i].mask & bytes);
      end
      ACC_W1C, ACC_ST: model[offset] = model[offset] & ~(wdata & reg_map[i].mask & bytes);
      ACC_WC: model[offset] = '0;
      default: ;
    endcase
  endfunction

  // WINDOW_START outside 96 to 2^20 - 3504 after the strobe merge is refused
  function automatic bit write_refused(int unsigned offset, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] bytes;
    int unsigned merged;
    if (offset != OffWindowStart) begin
      return 1'b0;
    end
    bytes  = strobe_mask(strb);
    merged = ((model[offset] & ~bytes) | (wdata & bytes)) & 32'h000F_FFFF;
    return (merged < WindowStartMin) || (merged > WindowStartMax);
  endfunction

  task automatic write_reg(int unsigned offset, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    bit refused;
    refused = write_refused(offset, wdata, strb);
    apb(1'b1, offset, wdata, strb, rdata, err);
    if (err != refused) begin
      fail($sformatf(
           "write 0x%03h of 0x%08h got PSLVERR %0d, expected %0d", offset, wdata, err, refused));
    end
    if (last_wait != 0) begin
      fail($sformatf("write 0x%03h took %0d wait states", offset, last_wait));
    end
    if (!refused) begin
      model_write(offset, wdata, strb);
    end
  endtask

  task automatic read_reg(int unsigned offset, output logic [31:0] rdata);
    bit err;
    apb(1'b0, offset, '0, 4'h0, rdata, err);
    if (err) begin
      fail($sformatf("read 0x%03h got PSLVERR", offset));
    end
    if (last_wait != 0) begin
      fail($sformatf("read 0x%03h took %0d wait states", offset, last_wait));
    end
  endtask

  task automatic expect_reg(int unsigned offset, logic [31:0] expected, string what);
    logic [31:0] rdata;
    read_reg(offset, rdata);
    if (rdata !== expected) begin
      fail($sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h", what, offset, rdata, expected));
    end
  endtask

  task automatic expect_error(bit write, int unsigned addr, logic [31:0] wdata, string what);
    logic [31:0] rdata;
    bit err;
    apb(write, addr, wdata, 4'hF, rdata, err);
    if (!err) begin
      fail($sformatf("%s: 0x%04h without PSLVERR", what, addr));
    end
    if (!write && rdata !== '0) begin
      fail($sformatf("%s: 0x%04h read 0x%08h with PSLVERR, expected 0", what, addr, rdata));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Status inputs and expected status words
  // ---------------------------------------------------------------------------
  logic [31:0] status_expect[int unsigned];
  lock_status_t lock_drive;

  task automatic drive_status();
    fe_status_t    fe;
    ts_status_t    ts;
    fft_status_t   fft;
    pilot_status_t pilot;
    acq_status_t   acq;
    loop_status_t  lp;
    est_status_t   est;
    meas_status_t  meas;
    fmt_status_t   fmt;
    fe = {$urandom, $urandom, $urandom};
    ts = {$urandom, $urandom};
    fft = $urandom;
    pilot = $urandom;
    acq = $urandom;
    lp = {$urandom, $urandom, $urandom};
    est = est_status_t'($urandom);
    meas = {$urandom, $urandom, $urandom, $urandom, $urandom};
    fmt = $urandom;
    cfg_bus.fe_status = fe;
    cfg_bus.ts_status = ts;
    cfg_bus.fft_status = fft;
    cfg_bus.pilot_status = pilot;
    cfg_bus.acq_status = acq;
    cfg_bus.loop_status = lp;
    cfg_bus.est_status = est;
    cfg_bus.meas_status = meas;
    cfg_bus.fmt_status = fmt;
    lock_drive = lock_status_t'($urandom);
    cfg_bus.lock_status = lock_drive;

    // field positions of the datasheet
    status_expect['h110] = {fe.dc_q, fe.dc_i};
    status_expect['h114] = {fe.iq_phase, fe.iq_gain};
    status_expect['h118] = (32'(fe.agc_geared) << 17) | (32'(fe.agc_settled) << 16)
                         | 32'(fe.agc_gain);
    status_expect['h120] = (32'(ts.timing) << 16) | (32'(ts.gi128) << 1) | 32'(ts.guard_found);
    status_expect['h124] = {ts.corr_metric, ts.frac_cfo};
    status_expect['h128] = (32'(fft.cir_skips) << 16) | (32'(fft.overrun_sticky) << 8) |
                           32'(fft.exponent);
    status_expect['h12C] = 32'(pilot.ready);
    status_expect['h130] = (32'(acq.preamble_last) << 28) | (32'(acq.lidx) << 16)
                         | (32'(acq.int_valid) << 12) | (32'(acq.lmod) << 8)
                         | 32'(acq.int_cfo[7:0]);
    status_expect['h134] = {lp.cpe, 13'd0, lp.settled, lp.clock_lock, lp.carrier_lock};
    status_expect['h138] = {8'd0, lp.cfo};
    status_expect['h13C] = lp.sco;
    status_expect['h140] = (32'(est.two_d) << 24) | (32'(est.flushed) << 16)
                         | (32'(est.grid_drops) << 8) | 32'(est.fclass);
    status_expect['h144] = (32'(meas.ingress_any) << 16) | 32'(meas.delay_spread);
    status_expect['h148] = (32'(fmt.fill_lo) << 16) | 32'(fmt.level);
    status_expect['h14C] = {16'd0, lock_drive.phase_error};
    status_expect['h150] = (32'(meas.ingress_count) << 16) | 32'(meas.mer_periods);
    status_expect['h154] = {meas.main_level, meas.echo_updates, 2'd0, meas.main_bin};
    for (int n = 0; n < 3; n++) begin
      status_expect['h158+4*n] = {meas.echo[n].level, meas.echo[n].valid, 5'd0, meas.echo[n].delay};
    end
  endtask

  // STATUS from the datasheet fields and the testbench's view of the block
  function automatic logic [31:0] status_word(logic [2:0] state, bit loops_open, bit running,
                                              bit free, bit input_rate, bit overrun);
    return (32'(overrun) << 17) | (32'(input_rate) << 16) | (32'(lock_drive.frame_lock) << 12)
         | (32'(lock_drive.freq_lock) << 11) | (32'(lock_drive.timing_lock) << 10) | (32'(free) << 9)
         | (32'(running) << 8) | (32'(loops_open) << 7) | (32'(state) << 4) | 32'(inst_id);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration seen by the units
  // ---------------------------------------------------------------------------

  // A reversed notch is disabled
  function automatic logic [NUM_NOTCH-1:0] notch_active();
    logic [NUM_NOTCH-1:0] active;
    for (int n = 0; n < NUM_NOTCH; n++) begin
      active[n] = applied['h014][n] && (applied['h020+8*n][19:0] <= applied['h024+8*n][19:0]);
    end
    return active;
  endfunction

  function automatic cfg_t expected_cfg();
    cfg_t c;
    logic [31:0] ctrl;
    logic [31:0] sctrl;
    ctrl           = model['h004];
    sctrl          = applied['h004];
    c              = '0;
    c.enable       = ctrl[0];
    c.rc_enable    = ctrl[12];
    c.manual       = sctrl[4];
    c.guard_auto   = sctrl[5];
    c.gi128        = sctrl[6];
    c.bw6          = sctrl[7];
    c.est_2d       = sctrl[8];
    c.window_start = applied['h008][19:0];
    c.kmin         = applied['h00C][19:0];
    c.kmax         = applied['h010][19:0];
    for (int n = 0; n < NUM_NOTCH; n++) begin
      c.notch[n].enable = notch_active()[n];
      c.notch[n].start  = applied['h020+8*n][19:0];
      c.notch[n].stop   = applied['h024+8*n][19:0];
    end
    c.man_timing         = applied['h060][12:0];
    c.man_nco            = model['h064][23:0];
    c.man_step           = model['h068];
    c.man_lmod           = model['h06C][1:0];
    c.man_fclass         = model['h06C][6:4];
    c.fclass_force       = model['h06C][8];
    c.dc_freeze          = model['h070][0];
    c.dc_override        = model['h070][1];
    c.iq_freeze          = model['h070][2];
    c.iq_override        = model['h070][3];
    c.agc_freeze         = model['h070][4];
    c.agc_override       = model['h070][5];
    c.dc_shift           = model['h070][11:8];
    c.iq_shift           = model['h070][15:12];
    c.agc_shift          = model['h070][19:16];
    c.dc_i_value         = model['h074][15:0];
    c.dc_q_value         = model['h074][31:16];
    c.iq_gain_value      = model['h078][15:0];
    c.iq_phase_value     = model['h078][31:16];
    c.agc_gain_value     = model['h07C][15:0];
    c.agc_target         = model['h07C][31:16];
    c.cl_kp_shift        = model['h080][4:0];
    c.cl_ki_shift        = model['h080][12:8];
    c.sl_kp_shift        = model['h080][20:16];
    c.sl_ki_shift        = model['h080][28:24];
    c.preamble_threshold = model['h084][15:0];
    c.guard_threshold    = model['h084][31:16];
    c.lock_threshold     = model['h088][15:0];
    c.lock_count         = model['h088][19:16];
    c.loss_count         = model['h088][23:20];
    c.timeout_agc        = model['h08C][7:0];
    c.timeout_timing     = model['h08C][15:8];
    c.timeout_cfo        = model['h08C][23:16];
    c.timeout_frame      = model['h090][15:8];
    c.timeout_pullin     = model['h08C][31:24];
    c.timeout_fill       = model['h090][7:0];
    c.release_hold       = model['h090][19:16];
    c.mer_group          = applied['h094][6:0];
    c.mer_qam_log2       = applied['h094][11:8];
    c.mer_avg            = applied['h098][2:0];
    c.echo_avg           = applied['h098][6:4];
    c.ingress_threshold  = applied['h098][15:8];
    c.echo_threshold     = applied['h098][23:16];
    c.echo_bin_width     = applied['h09C][15:0];
    return c;
  endfunction

  task automatic check_cfg(string what);
    cfg_t c;
    c = expected_cfg();
    if (cfg_bus.cfg !== c) begin
      fail($sformatf(
           "%s: unit configuration differs\n  got      %h\n  expected %h", what, cfg_bus.cfg, c));
    end
  endtask

  // Static values follow the registers while the datapath is in reset
  function automatic void apply_static();
    for (int i = 0; i < NumRegs; i++) begin
      if (reg_map[i].is_static) begin
        applied[reg_map[i].offset] = model[reg_map[i].offset];
      end
    end
  endfunction

  task automatic check_all_regs(string what);
    for (int i = 0; i < NumRegs; i++) begin
      if (reg_map[i].access == ACC_RW) begin
        expect_reg(reg_map[i].offset, model[reg_map[i].offset], what);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  assign cfg_bus.fe_events    = unit_events[0];
  assign cfg_bus.ts_events    = unit_events[1];
  assign cfg_bus.fft_events   = unit_events[2];
  assign cfg_bus.pilot_events = unit_events[3];
  assign cfg_bus.acq_events   = unit_events[4];
  assign cfg_bus.loop_events  = unit_events[5];
  assign cfg_bus.est_events   = unit_events[6];
  assign cfg_bus.meas_events  = unit_events[7];
  assign cfg_bus.fmt_events   = unit_events[8];

  // One-clock event pulse, called right after an edge
  task automatic pulse(int unsigned unit, logic [IRQ_W-1:0] bits);
    #(Skew);
    unit_events[unit] = bits;
    @(posedge clk);
    #(Skew);
    unit_events[unit] = '0;
  endtask

  // ---------------------------------------------------------------------------
  // S0 readers at full rate
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      due;
    logic [9:0]  addr;
    logic [31:0] old_data;
    logic [31:0] new_data;
    bit          known;
    bit          either;
  } reader_expect_t;

  reader_expect_t reader_queue[2][$];

  task automatic drive_reader(int unsigned index, bit req, logic [9:0] addr);
    if (index == 0) begin
      s0_arrive.req  = req;
      s0_arrive.addr = addr;
    end else begin
      s0_emit.req  = req;
      s0_emit.addr = addr;
    end
  endtask

  // Bursts of up to four back-to-back words, like a prefetching class stream,
  // then a pause that keeps the average at one word in ReaderPeriod clocks.
  task automatic reader(int unsigned index);
    reader_expect_t expect_item;
    logic [9:0] addr;
    int unsigned burst;
    forever begin
      @(posedge clk);
      if (!readers_on) begin
        continue;
      end
      burst = ($urandom_range(3) == 0) ? $urandom_range(4, 2) : 1;
      for (int k = 0; k < burst; k++) begin
        addr = 10'($urandom_range(S0_WORDS - 1));
        if (s0_pending && ($urandom_range(3) == 0)) begin
          addr = 10'(s0_pending_word);
        end
        #(Skew);
        drive_reader(index, 1'b1, addr);

        // wait for the grant
        forever begin
          @(posedge clk);
          if ((index == 0) ? s0_arrive.gnt : s0_emit.gnt) begin
            break;
          end
        end
        expect_item.due      = cycle + S0Latency;
        expect_item.addr     = addr;
        expect_item.old_data = s0_model[addr];
        expect_item.known    = s0_known[addr];
        expect_item.either   = s0_pending && (s0_pending_word == addr);
        expect_item.new_data = s0_pending_data;
        if (expect_item.either && !s0_pending_known) begin
          expect_item.known = 1'b0;
        end
        reader_queue[index].push_back(expect_item);
      end
      #(Skew);
      drive_reader(index, 1'b0, '0);
      repeat (ReaderPeriod * burst - 2 + $urandom_range(2)) @(posedge clk);
    end
  endtask

  // Responses in grant order, S0Latency clocks after each grant
  task automatic reader_monitor(int unsigned index);
    reader_expect_t expect_item;
    logic valid;
    logic [31:0] data;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        continue;
      end
      valid = (index == 0) ? s0_arrive.rsp_valid : s0_emit.rsp_valid;
      data  = (index == 0) ? s0_arrive.rsp_data : s0_emit.rsp_data;
      if (reader_queue[index].size() != 0 && reader_queue[index][0].due == cycle) begin
        expect_item = reader_queue[index].pop_front();
        if (valid !== 1'b1) begin
          fail($sformatf("reader %0d: no response %0d clocks after the grant", index, S0Latency));
        end else if (expect_item.known) begin
          if (expect_item.either) begin
            reader_either[index]++;
          end
          if (data !== expect_item.old_data
              && !(expect_item.either && data === expect_item.new_data)) begin
            fail($sformatf(
                 "reader %0d: word %0d read 0x%08h, expected 0x%08h",
                 index,
                 expect_item.addr,
                 data,
                 expect_item.old_data
                 ));
          end
        end
        reader_reads[index]++;
      end else if (valid === 1'b1) begin
        fail($sformatf("reader %0d: response without a grant", index));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read-window responder
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    rdwin.rsp_valid <= 1'b0;
    if (window_count > 0) begin
      window_count--;
      if (window_count == 0) begin
        rdwin.rsp_valid <= 1'b1;
        rdwin.rsp_data  <= window_data;
      end
    end
    if (rdwin.req === 1'b1 && window_latency > 0) begin
      window_data = window_answer(rdwin.space, rdwin.addr);
      if (window_latency == 1) begin
        rdwin.rsp_valid <= 1'b1;
        rdwin.rsp_data  <= window_data;
      end else begin
        window_count = window_latency - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic hard_reset(int unsigned clocks);
    #(Skew);
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (clocks) @(posedge clk);
    #(Skew);
    rst_n = 1'b1;
    foreach (reg_map[i]) begin
      model[reg_map[i].offset]   = reg_map[i].reset;
      applied[reg_map[i].offset] = reg_map[i].reset;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_cpd_regs_tests.svh"

  initial begin
    errors         = 0;
    cycle          = 0;
    readers_on     = 1'b0;
    window_latency = 0;
    window_count   = 0;
    s0_pending     = 1'b0;
    s0_max_wait    = 0;
    s0_apb_count   = 0;
    dp_fall_cycle  = -1;
    dp_rise_cycle  = -1;
    reader_reads   = '{0, 0};
    reader_either  = '{0, 0};
    foreach (unit_events[u]) unit_events[u] = '0;
    foreach (s0_known[w]) s0_known[w] = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    inst_id         = INST_ID_W'($urandom);
    s0_arrive.req   = 1'b0;
    s0_arrive.addr  = '0;
    s0_emit.req     = 1'b0;
    s0_emit.addr    = '0;
    rdwin.rsp_valid = 1'b0;
    rdwin.rsp_data  = '0;
    rst_n           = 1'b0;
    drive_status();

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "reset";
    end

    fork
      reader(0);
      reader(1);
      reader_monitor(0);
      reader_monitor(1);
    join_none

    @(posedge clk);
    hard_reset(ResetClocks);

    case (test_name)
      "reset":      test_reset();
      "rw":         test_rw();
      "errors":     test_errors();
      "irq":        test_irq();
      "counters":   test_counters();
      "s0":         test_s0();
      "soft_reset": test_soft_reset();
      "hard_reset": test_hard_reset();
      "static":     test_static();
      default:      fail($sformatf("unknown test %s", test_name));
    endcase

    idle(4);
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
