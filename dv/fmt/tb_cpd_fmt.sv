// =============================================================================
// tb_cpd_fmt.sv : cell formatter unit testbench
// =============================================================================

module tb_cpd_fmt;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam int unsigned WINDOW_START = 123_456;
  localparam int unsigned SYMBOL_CLOCKS = 33_280;
  localparam int unsigned PREAMBLE_BIT = 44;
  localparam int unsigned ONE_CELL_SPAN = 1000;

  logic clk = 1'b0;
  logic rst_n;
  logic dp_rst_n;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_eqc_if cells ();
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic [47:0] m_axis_tuser;
  logic        m_axis_tlast;

  cpd_fmt dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .cfg_bus      (cfg_bus),
      .cells        (cells),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  cpd_axis_chk u_axis_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast)
  );

  // ---------------------------------------------------------------------------
  // Expected output
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] data;
    logic [47:0] user;
    logic        last;
  } beat_t;

  beat_t expected[$];
  beat_t model_hold;
  logic  model_hold_valid;
  logic  model_preamble;
  seq_t  model_seq;
  int    errors = 0;
  int unsigned data_symbols = 0;
  int unsigned symbol_events = 0;
  int unsigned data_lasts = 0;

  // Events are counted across the datapath reset, as the register file does
  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_events = 0;
    end else if (cfg_bus.fmt_events[EV_SYMBOL]) begin
      symbol_events++;
    end
  end

  // Keep rule and TLAST on the last kept cell of each symbol
  task automatic model_cell(input logic first, input logic last, input logic preamble,
                            input seq_t seq, input cell_class_e cls, input span_t span,
                            input out_sample_t i, input out_sample_t q,
                            input logic [WEIGHT_W-1:0] weight);
    logic  keep;
    beat_t beat;
    if (first) begin
      model_preamble = preamble;
      model_seq      = seq;
    end
    keep = model_preamble ? (span >= SPAN_MARGIN && span < SPAN_MARGIN + KL1) : (cls == CLS_DATA);
    if (keep) begin
      beat.data = {q, i};
      beat.user = {
        3'b000, model_preamble, model_seq, CARRIER_W'(WINDOW_START - SPAN_MARGIN + span), weight
      };
      beat.last = 1'b0;
      if (model_hold_valid) expected.push_back(model_hold);
      model_hold       = beat;
      model_hold_valid = 1'b1;
    end
    if (last && model_hold_valid) begin
      if (!model_preamble) data_symbols++;
      model_hold.last = 1'b1;
      expected.push_back(model_hold);
      model_hold_valid = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cell source
  // ---------------------------------------------------------------------------
  typedef enum int {
    PROFILE_NORMAL,
    PROFILE_SPARSE,
    PROFILE_NONE,
    PROFILE_ALL,
    PROFILE_LAST_KEPT,
    PROFILE_ONE
  } profile_e;

  int unsigned valid_percent = 100;
  logic        check_no_stall = 1'b0;
  int unsigned gap_clocks = 0;
  int unsigned preamble_every = 5;
  int unsigned symbols_wanted = 0;
  int unsigned symbols_sent = 0;
  int unsigned cells_accepted = 0;
  int unsigned stall_clocks = 0;
  int unsigned gap_left = 0;
  int unsigned cell_index = 0;
  seq_t        next_seq = '0;
  logic        symbol_preamble;
  profile_e    profile;
  profile_e    profile_plan          [$];

  function automatic cell_class_e draw_class(input profile_e which, input span_t span);
    int unsigned roll = $urandom_range(999);
    if (span < SPAN_MARGIN || span >= SPAN_MARGIN + KL1) return CLS_MARGIN;
    case (which)
      PROFILE_ALL: return CLS_DATA;
      PROFILE_NONE: return cell_class_e'($urandom_range(5));
      PROFILE_SPARSE: return (roll < 2) ? CLS_DATA : cell_class_e'($urandom_range(5));
      PROFILE_LAST_KEPT: return (span == SPAN_MARGIN + KL1 - 1 || roll < 3) ? CLS_DATA : CLS_NULL;
      PROFILE_ONE: return (span == ONE_CELL_SPAN) ? CLS_DATA : CLS_NULL;
      default: begin
        if (roll < 820) return CLS_DATA;
        return cell_class_e'($urandom_range(6));
      end
    endcase
  endfunction

  task automatic present_cell();
    span_t span = SPAN_W'(cell_index);
    cells.valid  <= 1'b1;
    cells.first  <= (cell_index == 0);
    cells.last   <= (cell_index == SPAN_CELLS - 1);
    cells.span   <= span;
    cells.cls    <= draw_class(profile, span);
    cells.i      <= out_sample_t'($urandom());
    cells.q      <= out_sample_t'($urandom());
    cells.weight <= WEIGHT_W'($urandom());
    cells.erased <= 1'($urandom());
    // Only the first cell's descriptor counts, so the others carry noise
    if (cell_index == 0) begin
      cells.desc          <= sym_desc_t'({$urandom(), $urandom(), $urandom()});
      cells.desc.seq      <= next_seq;
      cells.desc.preamble <= symbol_preamble;
    end else begin
      cells.desc <= sym_desc_t'({$urandom(), $urandom(), $urandom()});
    end
  endtask

  task automatic start_symbol();
    cell_index = 0;
    symbol_preamble = (preamble_every != 0) && ($urandom_range(preamble_every - 1) == 0);
    if (profile_plan.size() != 0) begin
      profile = profile_plan.pop_front();
      symbol_preamble = (profile == PROFILE_NORMAL) ? symbol_preamble : 1'b0;
    end else begin
      profile = PROFILE_NORMAL;
    end
  endtask

  logic source_busy;

  always @(posedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      cells.valid <= 1'b0;
      source_busy      = 1'b0;
      model_hold_valid = 1'b0;
      next_seq         = '0;
      gap_left         = 0;
    end else begin
      if (cells.valid && !cells.ready) begin
        stall_clocks++;
      end
      if (cells.valid && cells.ready) begin
        model_cell(cells.first, cells.last, cells.desc.preamble, cells.desc.seq, cells.cls,
                   cells.span, cells.i, cells.q, cells.weight);
        cells_accepted++;
        cell_index++;
        if (cells.last) begin
          source_busy = 1'b0;
          symbols_sent++;
          next_seq++;
          gap_left = gap_clocks;
        end
      end
      if (!cells.valid || cells.ready) begin
        if (!source_busy && gap_left == 0 && symbols_sent < symbols_wanted) begin
          start_symbol();
          source_busy = 1'b1;
        end
        if (gap_left != 0) gap_left--;
        if (source_busy && $urandom_range(99) < valid_percent) begin
          present_cell();
        end else begin
          cells.valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream sink and scoreboard
  // ---------------------------------------------------------------------------
  typedef enum int {
    SINK_ALWAYS,
    SINK_RANDOM,
    SINK_FIXED_20
  } sink_e;

  sink_e       sink_mode = SINK_ALWAYS;
  int unsigned ready_percent = 100;
  logic        ready_hold = 1'b0;
  logic        ready_forced;
  int unsigned beats = 0;
  int unsigned lasts = 0;
  int unsigned max_level = 0;
  int unsigned last_handshake = 0;

  logic        sink_ready;

  always @(posedge clk) begin
    case (sink_mode)
      SINK_RANDOM:   sink_ready <= ($urandom_range(99) < ready_percent);
      SINK_FIXED_20: sink_ready <= (cycle % 5 == 4);
      default:       sink_ready <= 1'b1;
    endcase
  end

  assign m_axis_tready = ready_hold ? ready_forced : sink_ready;

  always @(posedge clk) begin
    if (rst_n && dp_rst_n && cfg_bus.fmt_status.level > max_level) begin
      max_level = cfg_bus.fmt_status.level;
    end
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      beat_t want;
      last_handshake = cycle;
      beats++;
      if (m_axis_tlast) lasts++;
      if (m_axis_tlast && !m_axis_tuser[PREAMBLE_BIT]) data_lasts++;
      if (expected.size() == 0) begin
        $display("FAIL beat %0d with nothing expected: user %012x", beats, m_axis_tuser);
        errors++;
      end else begin
        want = expected.pop_front();
        if ({m_axis_tdata, m_axis_tuser, m_axis_tlast} != want) begin
          if (errors < 20) begin
            $display("FAIL beat %0d: got %08x %012x %0d, want %08x %012x %0d", beats, m_axis_tdata,
                     m_axis_tuser, m_axis_tlast, want.data, want.user, want.last);
          end
          errors++;
        end
      end
    end

    // A reset keeps only the beat that is held in the output register
    if (!rst_n) begin
      expected.delete();
      data_lasts = 0;
    end else if (!dp_rst_n) begin
      if (m_axis_tvalid && !m_axis_tready && expected.size() != 0) begin
        beat_t held;
        held = expected[0];
        expected.delete();
        expected.push_back(held);
      end else begin
        expected.delete();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic hard_reset();
    rst_n    <= 1'b0;
    dp_rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n    <= 1'b1;
    dp_rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_symbols(input int unsigned count);
    symbols_wanted = symbols_sent + count;
    wait (symbols_sent >= symbols_wanted);
  endtask

  task automatic drain();
    int unsigned quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet = (m_axis_tvalid || cfg_bus.fmt_status.level != 0) ? 0 : quiet + 1;
    end
    if (expected.size() != 0 || model_hold_valid) begin
      $display("FAIL %0d expected beats never left", expected.size());
      errors++;
    end
  endtask

  // Soft reset while a beat waits, then take it in the first clock after
  task automatic soft_reset_held_beat();
    int unsigned release_cycle;
    wait (m_axis_tvalid && beats > 100);
    @(posedge clk);
    ready_forced <= 1'b0;
    ready_hold   <= 1'b1;
    repeat (3) @(posedge clk);
    while (!m_axis_tvalid) @(posedge clk);
    dp_rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    if (!m_axis_tvalid) begin
      $display("FAIL TVALID dropped during the datapath reset");
      errors++;
    end
    dp_rst_n     <= 1'b1;
    ready_forced <= 1'b1;
    @(posedge clk);
    release_cycle = cycle;
    @(posedge clk);
    if (last_handshake != release_cycle) begin
      $display("FAIL held beat not taken in the first clock after reset (%0d, %0d)",
               last_handshake, release_cycle);
      errors++;
    end
    ready_hold <= 1'b0;
  endtask

  // Three one-cell data symbols wait behind TREADY. The first is presented and
  // is taken during the datapath reset, the other two are lost with the buffer.
  task automatic soft_reset_events();
    int unsigned symbols_before;
    int waiting;
    preamble_every = 0;
    ready_forced <= 1'b0;
    ready_hold   <= 1'b1;
    profile_plan = '{PROFILE_ONE, PROFILE_ONE, PROFILE_ONE};
    run_symbols(3);
    repeat (20) @(posedge clk);
    waiting = int'(cfg_bus.fmt_status.level) + int'(dut.pf_count);
    if (!m_axis_tvalid || !m_axis_tlast || waiting != 2 || symbol_events != 0) begin
      $display("FAIL setup: TVALID %0d, TLAST %0d, %0d beats waiting, %0d symbol events",
               m_axis_tvalid, m_axis_tlast, waiting, symbol_events);
      errors++;
    end
    dp_rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    ready_forced <= 1'b1;
    repeat (2) @(posedge clk);
    dp_rst_n   <= 1'b1;
    ready_hold <= 1'b0;
    repeat (4) @(posedge clk);
    $display("FIGURE fmt_reset_symbol_events %0d", symbol_events);
    if (symbol_events != 1 || data_lasts != 1) begin
      $display("FAIL %0d symbol events and %0d data TLAST beats across the reset, want 1",
               symbol_events, data_lasts);
      errors++;
    end
    symbols_before = data_symbols;
    profile_plan   = '{PROFILE_ONE, PROFILE_NORMAL, PROFILE_ONE};
    run_symbols(6);
    symbols_wanted = symbols_sent;
    drain();
    if (symbol_events != 1 + data_symbols - symbols_before) begin
      $display("FAIL %0d symbol events, want %0d", symbol_events,
               1 + data_symbols - symbols_before);
      errors++;
    end
  endtask

  string test_name;

  initial begin
    rst_n    = 1'b0;
    dp_rst_n = 1'b0;
    cells.valid = 1'b0;
    sink_ready = 1'b0;
    ready_forced = 1'b0;
    cfg_bus.cfg = '0;
    cfg_bus.cfg.enable = 1'b1;
    cfg_bus.cfg.window_start = CARRIER_W'(WINDOW_START);
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    hard_reset();

    case (test_name)
      "basic": begin
        valid_percent = 90;
        profile_plan = '{
            PROFILE_NORMAL,
            PROFILE_NONE,
            PROFILE_LAST_KEPT,
            PROFILE_SPARSE,
            PROFILE_ALL,
            PROFILE_NORMAL
        };
        run_symbols(12);
      end
      "random_bp": begin
        sink_mode = SINK_RANDOM;
        ready_percent = 50;
        run_symbols(10);
      end
      "low80_random": begin
        sink_mode = SINK_RANDOM;
        ready_percent = 20;
        gap_clocks = SYMBOL_CLOCKS - SPAN_CELLS;
        check_no_stall = 1'b1;
        run_symbols(8);
      end
      "low80_fixed": begin
        sink_mode = SINK_FIXED_20;
        gap_clocks = SYMBOL_CLOCKS - SPAN_CELLS;
        check_no_stall = 1'b1;
        profile_plan = '{PROFILE_ALL, PROFILE_ALL, PROFILE_ALL};
        run_symbols(6);
      end
      "long_stall": begin
        preamble_every = 0;
        ready_forced <= 1'b0;
        ready_hold   <= 1'b1;
        profile_plan = '{PROFILE_ALL, PROFILE_NORMAL};
        gap_clocks = SYMBOL_CLOCKS - SPAN_CELLS;
        symbols_wanted = 2;
        repeat (40_000) @(posedge clk);
        $display("FIGURE fmt_long_stall_cells_accepted %0d", cells_accepted);
        $display("FIGURE fmt_long_stall_level %0d", cfg_bus.fmt_status.level);
        ready_hold <= 1'b0;
        run_symbols(2);
      end
      "soft_reset": begin
        sink_mode = SINK_RANDOM;
        ready_percent = 60;
        symbols_wanted = 40;
        soft_reset_held_beat();
        run_symbols(2);
        soft_reset_held_beat();
        run_symbols(2);
      end
      "hard_reset": begin
        sink_mode = SINK_RANDOM;
        ready_percent = 70;
        symbols_wanted = 40;
        wait (beats > 500);
        hard_reset();
        run_symbols(2);
        wait (beats > 4000);
        repeat (7) @(posedge clk);
        hard_reset();
        run_symbols(3);
      end
      "soft_reset_events": begin
        soft_reset_events();
      end
      "sparse": begin
        preamble_every = 0;
        sink_mode = SINK_RANDOM;
        ready_percent = 30;
        ready_forced <= 1'b0;
        ready_hold   <= 1'b1;
        for (int n = 0; n < 20; n++) profile_plan.push_back(PROFILE_SPARSE);
        profile_plan.push_back(PROFILE_NONE);
        profile_plan.push_back(PROFILE_LAST_KEPT);
        symbols_wanted = 22;
        repeat (20 * SPAN_CELLS) @(posedge clk);
        ready_hold <= 1'b0;
        wait (symbols_sent >= symbols_wanted);
      end
      default: begin
        $display("FAIL unknown test %s", test_name);
        errors++;
      end
    endcase

    symbols_wanted = symbols_sent;
    drain();
    $display("FIGURE fmt_symbols_in %0d", symbols_sent);
    $display("FIGURE fmt_beats_out %0d", beats);
    $display("FIGURE fmt_tlast_out %0d", lasts);
    $display("FIGURE fmt_max_level %0d", max_level);
    $display("FIGURE fmt_input_stall_clocks %0d", stall_clocks);
    $display("FIGURE fmt_symbol_events %0d", symbol_events);
    if (symbol_events != data_lasts) begin
      $display("FAIL %0d symbol events for %0d data TLAST beats taken", symbol_events, data_lasts);
      errors++;
    end
    if (test_name == "basic" && symbol_events != data_symbols) begin
      $display("FAIL %0d symbol events for %0d data symbols", symbol_events, data_symbols);
      errors++;
    end
    if (check_no_stall && stall_clocks != 0) begin
      $display("FAIL input stalled for %0d clocks at the symbol rate", stall_clocks);
      errors++;
    end
    if (errors == 0 && beats != 0) begin
      $display("TEST PASS");
    end else begin
      $display("FAIL %0d errors, %0d beats", errors, beats);
    end
    $finish;
  end

endmodule
