// =============================================================================
// tb_cpd_acq.sv : probe pass and release testbench
// =============================================================================

module tb_cpd_acq;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 400000;
  localparam int unsigned MAX_SYMBOLS = 64;
  localparam int unsigned MAX_ENTRIES = NUM_CP + 2;
  localparam int unsigned PASS_LIMIT = 500;
  localparam int unsigned DATA_LEVEL = 20000;
  localparam int unsigned INGRESS_LEVEL = 120000;
  localparam int unsigned TONE_LEVEL = 131071;
  localparam logic [15:0] THRESHOLD = 16'd768;
  localparam logic [15:0] GUARD_THRESHOLD = 16'h8000;
  localparam int NO_RATIO = -1;
  localparam carrier_t WINDOW_DEFAULT = 20'd3408;
  localparam int unsigned MIN_VOTES = 8;
  localparam int unsigned GROUP_MAX = 80;
  localparam int unsigned MANUAL_GEARS_END = 5120;

  // scattered-pilot arguments
  localparam int SP_COUNTED = -2;
  localparam int SP_NONE = -1;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces and design
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_release_if release_bus ();
  cpd_probe_if probe ();
  cpd_cplist_if cplist ();
  cpd_cp_if cp ();
  cpd_loop_if loop ();
  cpd_lock_if lock ();

  // The AGC gears never start in this testbench
  initial cfg_bus.fe_status = '0;

  cpd_acq u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus.acq),
      .release_bus(release_bus.acq),
      .probe      (probe.acq),
      .cplist     (cplist.acq),
      .cp         (cp.acq),
      .loop       (loop.acq),
      .lock       (lock.acq)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned errors;
  int unsigned list_gap_percent;
  int unsigned ready_gap_percent;

  // current symbol's bins, list and expected vote
  int          bin_i                [      FFT_N];
  int          bin_q                [      FFT_N];
  int unsigned entry_count;
  logic        list_empty;
  span_t       entry_span           [MAX_ENTRIES];
  logic        entry_sign           [MAX_ENTRIES];
  logic        holding;

  int unsigned cp_beats;
  int unsigned cp_base;
  int unsigned max_pass_clocks;
  int unsigned max_pass_clocks_guard[          2];
  int unsigned preamble_events;

  int          data_level;
  int          guard_select;
  logic        expect_decided;
  sym_desc_t   released;
  logic        last_drop;
  int unsigned corrections;
  int unsigned held_mismatches;
  int unsigned decided_symbols;
  int unsigned undecided_symbols;
  int unsigned votes_win_min;
  int unsigned votes_second_max;
  real         undecided_ratio_max;
  int unsigned plain_sum_wrong;

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Mock FFT probe port
  // ---------------------------------------------------------------------------
  localparam int unsigned LATENCY = probe.PROBE_LATENCY;

  logic        [LATENCY-1:0] probe_pipe_valid;
  bin_t                      probe_pipe_bin   [LATENCY];
  int unsigned               probe_hits       [  FFT_N];
  int unsigned               expected_hits    [  FFT_N];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_pipe_valid <= '0;
    end else begin
      probe_pipe_valid <= {probe_pipe_valid[LATENCY-2:0], probe.req};
      if (probe.req && !holding) begin
        fail("probe request while no result is held");
      end
      if (probe.req) begin
        probe_hits[probe.bin] <= probe_hits[probe.bin] + 1;
      end
    end
    probe_pipe_bin[0] <= probe.bin;
    for (int stage = 1; stage < LATENCY; stage++) begin
      probe_pipe_bin[stage] <= probe_pipe_bin[stage-1];
    end
  end

  assign probe.rsp_valid = probe_pipe_valid[LATENCY-1];
  assign probe.rsp_i     = FFT_W'(bin_i[probe_pipe_bin[LATENCY-1]]);
  assign probe.rsp_q     = FFT_W'(bin_q[probe_pipe_bin[LATENCY-1]]);

  // ---------------------------------------------------------------------------
  // Mock CP list
  // ---------------------------------------------------------------------------
  initial begin
    cplist.valid = 1'b0;
    cplist.span  = '0;
    cplist.sign  = 1'b0;
    cplist.last  = 1'b0;
    cplist.empty = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && cplist.start) begin
        int unsigned count;
        logic        taken;
        count = list_empty ? 1 : entry_count;
        repeat (2) @(negedge clk);
        for (int unsigned entry = 0; entry < count; entry++) begin
          while ($urandom_range(99) < list_gap_percent) @(negedge clk);
          cplist.valid = 1'b1;
          cplist.span  = list_empty ? '0 : entry_span[entry];
          cplist.sign  = list_empty ? 1'b0 : entry_sign[entry];
          cplist.last  = (entry == count - 1);
          cplist.empty = list_empty;
          do begin
            taken = cplist.ready;
            @(negedge clk);
          end while (!taken && rst_n);
          cplist.valid = 1'b0;
          cplist.last  = 1'b0;
          cplist.empty = 1'b0;
          if (!rst_n) break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CP stream check
  // ---------------------------------------------------------------------------
  seq_t current_seq;

  always_ff @(posedge clk) begin
    if (rst_n && cp.valid) begin
      automatic int unsigned beat = cp_beats - cp_base;
      automatic bin_t        bin = BIN_W'(entry_span[beat] + BIN_W'(FFT_N - SPAN_HALF));
      if (beat >= entry_count || list_empty) begin
        fail($sformatf("CP beat %0d beyond the list of %0d", beat, entry_count));
      end else begin
        if (cp.span !== entry_span[beat] || cp.sign !== entry_sign[beat]) begin
          fail($sformatf(
               "CP beat %0d span %0d sign %0d, expected %0d %0d",
               beat,
               cp.span,
               cp.sign,
               entry_span[beat],
               entry_sign[beat]
               ));
        end
        if (int'(cp.i) != bin_i[bin] || int'(cp.q) != bin_q[bin]) begin
          fail($sformatf(
               "CP beat %0d value %0d %0d, expected %0d %0d",
               beat,
               cp.i,
               cp.q,
               bin_i[bin],
               bin_q[bin]
               ));
        end
        if (cp.first !== (beat == 0) || cp.last !== (beat == entry_count - 1)) begin
          fail($sformatf("CP beat %0d first %0d last %0d", beat, cp.first, cp.last));
        end
        if (cp.seq !== current_seq) begin
          fail($sformatf("CP beat %0d seq %0d, expected %0d", beat, cp.seq, current_seq));
        end
      end
      cp_beats <= cp_beats + 1;
    end
  end

  initial begin
    cp_beats        = 0;
    preamble_events = 0;
  end

  always_ff @(posedge clk) begin
    if (rst_n && cfg_bus.acq_events[EV_PREAMBLE]) begin
      preamble_events <= preamble_events + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol stimulus
  // ---------------------------------------------------------------------------

  function automatic longint carrier_of(input int span);
    return longint'(cfg_bus.cfg.window_start) - SPAN_MARGIN + span;
  endfunction

  function automatic logic in_signal(input int span);
    longint carrier;
    carrier = carrier_of(span);
    return (span >= SPAN_MARGIN) && (span < SPAN_MARGIN + KL1)
        && (carrier >= cfg_bus.cfg.kmin) && (carrier <= cfg_bus.cfg.kmax);
  endfunction

  function automatic logic is_cp(input longint carrier);
    for (int index = 0; index < NUM_CP; index++) begin
      if (carrier % KL1 == CP_INDEX[index]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int span_bin(input int span);
    return int'(BIN_W'(span + (FFT_N - SPAN_HALF)));
  endfunction

  // The window's continual pilots inside [Kmin, Kmax], cut to count entries
  task automatic make_list(input int unsigned count);
    entry_count = 0;
    for (int span = SPAN_MARGIN; span < SPAN_MARGIN + KL1; span++) begin
      if (entry_count < count && in_signal(span) && is_cp(carrier_of(span))) begin
        entry_span[entry_count] = SPAN_W'(span);
        entry_sign[entry_count] = 1'($urandom_range(1));
        entry_count++;
      end
    end
    list_empty = (entry_count == 0);
  endtask

  function automatic int random_level(input int unsigned level);
    return $signed($urandom_range(2 * level)) - $signed(level);
  endfunction

  function automatic int grid_comb(input longint carrier, input logic gi128);
    int dx;
    dx = gi128 ? DX_1_128 : DX_1_64;
    if (carrier % dx != 0) begin
      return -1;
    end
    return int'((carrier % (DY * dx)) / dx);
  endfunction

  // Data cells everywhere, then the pilots boosted by 7/3. The scattered
  // pilots of comb sp_comb fill the signal, and a decoy comb one step away
  // fills every other span carrier, so a probe outside the signal is seen.
  int tone_span;
  int split_comb;
  int corner_pilots;
  logic corner_vote_at_4;
  logic [31:0] reset_word;

  task automatic make_bins(input logic cps_present, input int ingress_entry, input int sp_comb,
                           input logic gi128, input logic sp_tone);
    int pilot_level;
    pilot_level = (data_level * 7 * 816) / (3 * 1000);
    for (int bin = 0; bin < FFT_N; bin++) begin
      bin_i[bin] = random_level(data_level);
      bin_q[bin] = random_level(data_level);
    end
    // with split_comb set, two groups in five take their pilot from it
    if (sp_comb >= 0) begin
      automatic int position = 0;
      for (int span = 0; span < SPAN_CELLS; span++) begin
        automatic int   comb = grid_comb(carrier_of(span), gi128);
        automatic int   bin = span_bin(span);
        automatic int   own = sp_comb;
        automatic logic signal = in_signal(span);
        if (span >= SPAN_MARGIN && comb >= 0) begin
          if (split_comb >= 0 && (position / DY) % 5 >= 3) begin
            own = split_comb;
          end
          position++;
        end
        if (signal ? (comb == own) : (comb == (sp_comb + 1) % DY)) begin
          bin_i[bin] = $urandom_range(1) ? -pilot_level : pilot_level;
          bin_q[bin] = 0;
        end
      end
    end
    if (cps_present) begin
      for (int unsigned entry = 0; entry < entry_count; entry++) begin
        automatic int bin = span_bin(entry_span[entry]);
        bin_i[bin] = entry_sign[entry] ? -pilot_level : pilot_level;
        bin_q[bin] = 0;
      end
    end
    // 4096-QAM corner points (+-47, +-47) of power 1.62 beside the first
    // corner_pilots pilots
    for (int unsigned entry = 0; entry < entry_count && entry < corner_pilots; entry++) begin
      automatic int bin = span_bin(entry_span[entry]);
      for (int side = -1; side <= 1; side += 2) begin
        automatic int neighbour = int'(BIN_W'(bin + side));
        bin_i[neighbour] = ($urandom_range(1) ? -1 : 1) * (data_level * 7344) / 10000;
        bin_q[neighbour] = ($urandom_range(1) ? -1 : 1) * (data_level * 7344) / 10000;
      end
    end
    if (ingress_entry >= 0) begin
      automatic int bin = span_bin(entry_span[ingress_entry]);
      bin_i[bin] = INGRESS_LEVEL;
      bin_q[bin] = -int'(INGRESS_LEVEL / 2);
    end
    // one full-scale tone on a grid carrier of another comb, away from the CPs
    tone_span = -1;
    if (sp_tone) begin
      for (int attempt = 0; attempt < 10000 && tone_span < 0; attempt++) begin
        automatic int span = $urandom_range(SPAN_MARGIN + KL1 - 1, SPAN_MARGIN);
        automatic int comb = grid_comb(carrier_of(span), gi128);
        if (in_signal(span) && comb >= 0 && comb != sp_comb && !is_cp(carrier_of(span))) begin
          tone_span = span;
        end
      end
      if (tone_span < 0) begin
        fail("no carrier for the tone");
      end else begin
        bin_i[span_bin(tone_span)] = TONE_LEVEL;
        bin_q[span_bin(tone_span)] = -TONE_LEVEL;
      end
    end
  endtask

  // Comb decision by the datapath rule, from absolute carrier numbers. The
  // grid carriers of the window are taken in fours, each group votes for the
  // comb of its strongest carrier inside [Kmin, Kmax].
  int unsigned rule_votes[DY];
  longint      plain_sum [DY];

  task automatic rule_comb(input logic gi128, output logic decided, output int comb);
    int     dx;
    int     position;
    longint best_power;
    int     best_comb;
    int     win;
    int     second;
    dx         = gi128 ? DX_1_128 : DX_1_64;
    position   = 0;
    best_comb  = -1;
    best_power = 0;
    for (int index = 0; index < DY; index++) begin
      rule_votes[index] = 0;
      plain_sum[index]  = 0;
    end
    for (int span = SPAN_MARGIN; span < SPAN_MARGIN + KL1; span++) begin
      automatic longint carrier = carrier_of(span);
      if (carrier % dx == 0) begin
        if (in_signal(span)) begin
          automatic int bin = span_bin(span);
          automatic
          longint
          power = longint'(bin_i[bin]) * bin_i[bin] + longint'(bin_q[bin]) * bin_q[bin];
          automatic int here = grid_comb(carrier, gi128);
          plain_sum[here] += power;
          if (best_comb < 0 || power > best_power) begin
            best_comb  = here;
            best_power = power;
          end
        end
        position++;
        if (position % DY == 0) begin
          if (best_comb >= 0) begin
            rule_votes[best_comb]++;
          end
          best_comb = -1;
        end
      end
    end
    if (best_comb >= 0) begin
      rule_votes[best_comb]++;
    end
    comb = 0;
    for (int index = 1; index < DY; index++) begin
      if (rule_votes[index] > rule_votes[comb]) begin
        comb = index;
      end
    end
    second = 0;
    for (int index = 0; index < DY; index++) begin
      if (index != comb && rule_votes[index] > second) begin
        second = rule_votes[index];
      end
    end
    win = rule_votes[comb];
    decided = (win >= MIN_VOTES) && (win > 2 * second);
  endtask

  // Vote by the datapath rule on the stimulus bins
  function automatic logic expected_preamble(input logic [15:0] threshold);
    int unsigned pass;
    pass = 0;
    if (list_empty) begin
      return 1'b0;
    end
    for (int unsigned entry = 0; entry < entry_count; entry++) begin
      automatic int     bin = int'(BIN_W'(entry_span[entry] + BIN_W'(FFT_N - SPAN_HALF)));
      automatic int     below = int'(BIN_W'(bin - 1));
      automatic int     above = int'(BIN_W'(bin + 1));
      automatic longint centre_power;
      automatic longint neighbour_power;
      centre_power = longint'(bin_i[bin]) * bin_i[bin] + longint'(bin_q[bin]) * bin_q[bin];
      neighbour_power = longint'(bin_i[below]) * bin_i[below]
          + longint'(bin_q[below]) * bin_q[below] + longint'(bin_i[above]) * bin_i[above]
          + longint'(bin_q[above]) * bin_q[above];
      if (centre_power * 512 > longint'(threshold) * neighbour_power) begin
        pass++;
      end
    end
    return (2 * pass < entry_count);
  endfunction

  // Integer offset search by the datapath rule on the stimulus bins
  localparam int SEARCH_RANGE = 50;
  localparam int SEARCH_SIDE = SEARCH_RANGE + 2;

  task automatic rule_search(output logic decided, output int hypothesis);
    int     votes  [        2*SEARCH_RANGE+1];
    longint power  [-SEARCH_SIDE:SEARCH_SIDE];
    int     best;
    int     best_m;
    int     second;
    foreach (votes[h]) votes[h] = 0;
    for (int unsigned entry = 0; entry < entry_count; entry++) begin
      for (int d = -SEARCH_SIDE; d <= SEARCH_SIDE; d++) begin
        automatic int b = int'(BIN_W'(span_bin(entry_span[entry]) + d));
        power[d] = longint'(bin_i[b]) * bin_i[b] + longint'(bin_q[b]) * bin_q[b];
      end
      for (int m = -SEARCH_RANGE; m <= SEARCH_RANGE; m++) begin
        if (512 * power[m] > longint'(THRESHOLD) * (power[m-2] + power[m+2])) begin
          votes[m+SEARCH_RANGE]++;
        end
      end
    end
    best   = 0;
    best_m = -SEARCH_RANGE;
    for (int m = -SEARCH_RANGE; m <= SEARCH_RANGE; m++) begin
      if (votes[m+SEARCH_RANGE] > best) begin
        best   = votes[m+SEARCH_RANGE];
        best_m = m;
      end
    end
    second = 0;
    for (int m = -SEARCH_RANGE; m <= SEARCH_RANGE; m++) begin
      if ((m - best_m >= 2 || best_m - m >= 2) && votes[m+SEARCH_RANGE] > second) begin
        second = votes[m+SEARCH_RANGE];
      end
    end
    decided = !list_empty && (best >= MIN_VOTES) && (best > 2 * second);
    hypothesis = best_m;
    if (best_m > -SEARCH_RANGE && 2 * votes[best_m-1+SEARCH_RANGE] >= best) begin
      hypothesis = best_m - 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // One symbol through done, probe pass and release
  // ---------------------------------------------------------------------------
  logic              expected_int_valid;
  logic signed [7:0] expected_int_cfo;
  logic              search_known;
  logic              search_decided_last;
  int                search_hypothesis_last;
  seq_t              search_seq_last;
  logic              expected_remeasure;
  logic              expected_dropped_last;
  woff_t             expected_timeline_woff;
  logic              expected_judged_once;
  logic              expected_drained_once;
  logic              ratio_known;
  seq_t              ratio_seq;
  logic              ratio_low;
  int unsigned       held_symbols;
  int unsigned       low_ratio_drops;
  int unsigned       agc_drops;

  // Ratio report sent with the next symbol, and the sequence number it carries
  int                next_ratio = NO_RATIO;
  int                next_ratio_seq = -1;
  int unsigned       searches;
  int unsigned       max_search_clocks;
  int unsigned       lock_reports;
  int unsigned       old_run_symbols;
  lidx_t             expected_lidx_next;
  logic              expected_lidx_known;
  logic              expected_seq_known;
  seq_t              expected_seq_last;
  logic              expected_pending;
  logic        [1:0] expected_pending_offset;

  function automatic lidx_t counted_lidx(input seq_t seq = expected_seq_last + 1'b1);
    if (expected_lidx_known && !cfg_bus.cfg.manual) begin
      return expected_lidx_next + LIDX_W'(seq - expected_seq_last - 1'b1);
    end
    if (expected_lidx_known) begin
      return expected_lidx_next;
    end
    return cfg_bus.cfg.manual ? LIDX_W'(cfg_bus.cfg.man_lmod) : '0;
  endfunction

  task automatic run_symbol(input seq_t seq, input logic cps_present, input int ingress_entry,
                            input logic cpe_valid, input int unsigned list_size, input int sp_comb,
                            input logic sp_tone);
    timing_desc_t             timing;
    logic         [EXP_W-1:0] exponent;
    sym_desc_t                expected;
    int unsigned              clocks;
    logic                     vote;
    logic                     comb_decided;
    int                       comb;
    logic                     gap;
    logic                     mismatch;
    logic                     confirmed;
    logic                     correct;
    logic         [      1:0] offset;
    lidx_t                    counted;
    logic                     searched;
    logic                     search_decided;
    int                       search_hypothesis;
    logic                     remeasure;
    logic                     remeasured;
    logic                     drop;
    logic                     agc_drop;
    logic                     stale;
    seq_t                     distance;
    seq_t                     drain_distance;
    logic                     judged;
    logic                     held;
    logic                     low;
    woff_t                    timeline_woff;

    timing.seq   = seq;
    timing.woff  = WOFF_W'($urandom_range(4095));
    timing.gi128 = (guard_select < 0) ? 1'($urandom_range(1)) : 1'(guard_select);
    exponent     = EXP_W'($urandom_range(31));

    if (sp_comb == SP_COUNTED) begin
      sp_comb = cps_present ? int'(counted_lidx(seq) % DY) : SP_NONE;
    end
    make_list(list_size);
    make_bins(cps_present, ingress_entry, sp_comb, timing.gi128, sp_tone);
    vote = expected_preamble(cfg_bus.cfg.preamble_threshold);
    corner_vote_at_4 = expected_preamble(16'h0400);
    // A vote over fewer than four pilots can go either way on a preamble, and
    // there only the rule is checked
    if (entry_count >= 4 && vote !== !cps_present) begin
      fail($sformatf("seq %0d: the rule votes %0d with CPs present %0d", seq, vote, cps_present));
    end
    rule_comb(timing.gi128, comb_decided, comb);
    stale = !cfg_bus.cfg.manual && !cfg_bus.run_framed;
    searched = !cfg_bus.cfg.manual && !expected_int_valid && !stale;
    search_decided = 1'b0;
    search_hypothesis = 0;
    if (searched) begin
      rule_search(search_decided, search_hypothesis);
    end

    // every bin the pass should read, once
    for (int bin = 0; bin < FFT_N; bin++) begin
      probe_hits[bin]    = 0;
      expected_hits[bin] = 0;
    end
    if (!list_empty) begin
      for (int unsigned entry = 0; entry < entry_count; entry++) begin
        for (int step = -1; step <= 1; step++) begin
          expected_hits[int'(BIN_W'(span_bin(entry_span[entry])+step))]++;
        end
      end
    end
    if (!vote) begin
      for (int span = 0; span < SPAN_CELLS; span++) begin
        if (in_signal(span) && grid_comb(carrier_of(span), timing.gi128) >= 0) begin
          expected_hits[span_bin(span)]++;
        end
      end
    end
    if (searched && !list_empty) begin
      for (int unsigned entry = 0; entry < entry_count; entry++) begin
        for (int d = -SEARCH_SIDE; d <= SEARCH_SIDE; d++) begin
          expected_hits[int'(BIN_W'(span_bin(entry_span[entry])+d))]++;
        end
      end
    end

    // ratio report of the time synchronizer, ahead of the done pulse
    if (next_ratio != NO_RATIO) begin
      @(negedge clk);
      lock.ratio_valid = 1'b1;
      lock.ratio_seq   = (next_ratio_seq < 0) ? seq : SEQ_W'(next_ratio_seq);
      lock.ratio       = 16'(next_ratio);
      ratio_known      = 1'b1;
      ratio_seq        = lock.ratio_seq;
      ratio_low        = lock.ratio < cfg_bus.cfg.guard_threshold;
      @(negedge clk);
      lock.ratio_valid = 1'b0;
      next_ratio       = NO_RATIO;
      next_ratio_seq   = -1;
    end

    current_seq           = seq;
    cp_base               = cp_beats;
    cfg_bus.cfg.rc_enable = 1'($urandom_range(1));
    loop.cpe_valid        = cpe_valid;
    loop.cpe              = PHASE_W'($urandom);

    // done pulse
    @(negedge clk);
    holding                   = 1'b1;
    release_bus.done          = 1'b1;
    release_bus.done_desc     = timing;
    release_bus.done_exponent = exponent;
    @(negedge clk);
    release_bus.done = 1'b0;
    release_bus.done_desc = '0;
    release_bus.done_exponent = '0;

    // expected descriptor
    gap = !expected_seq_known || (seq != expected_seq_last + 1'b1);
    counted = vote ? '0 : counted_lidx(seq);
    offset = 2'(comb) - counted[1:0];
    mismatch = !vote && comb_decided && (offset != 2'd0);
    confirmed = mismatch && expected_pending && (expected_pending_offset == offset) && !gap;
    remeasure = !cfg_bus.cfg.manual && (expected_remeasure || gap);
    remeasured = remeasure && !vote && comb_decided;
    correct = !cfg_bus.cfg.manual && (confirmed || (remeasured && mismatch));
    distance = seq - cfg_bus.release_from;
    drain_distance = seq - cfg_bus.drain_from;
    judged = cfg_bus.cfg.manual || (!stale && (expected_judged_once
           || (cfg_bus.release_open && !distance[SEQ_W-1])));
    held = !cfg_bus.cfg.manual && !(expected_drained_once
         || (cfg_bus.drain_open && !drain_distance[SEQ_W-1]));
    low = !cfg_bus.cfg.manual && ratio_known && ratio_seq == seq && ratio_low;
    agc_drop = cfg_bus.cfg.manual && cfg_bus.fe_status.agc_geared && !agc_window_closed
             && (int'(cfg_bus.cfg.man_timing) + int'(seq) * (FFT_N + (cfg_bus.cfg.gi128 ? 32 : 64))
                 < MANUAL_GEARS_END);
    drop = !judged || held || low || agc_drop;
    expected.seq = seq;
    expected.preamble = vote;
    expected.rc_enable = cfg_bus.cfg.rc_enable;
    expected.gi128 = timing.gi128;
    expected.cpe = cpe_valid ? loop.cpe : '0;
    expected.exponent = exponent;
    expected.flush = gap || correct || (!cfg_bus.cfg.manual && expected_dropped_last);
    timeline_woff = expected.flush ? timing.woff : expected_timeline_woff;
    expected.woff = timing.woff - timeline_woff;
    expected.lidx = correct ? counted + LIDX_W'(offset) : counted;
    // a symbol of the old run leaves the state alone
    if (stale) begin
      old_run_symbols++;
    end else begin
      expected_lidx_known = 1'b1;
      expected_lidx_next = vote ? '0 : expected.lidx + 1'b1;
      expected_seq_known = 1'b1;
      expected_seq_last = seq;
      expected_pending = mismatch && !confirmed && !remeasured;
      expected_pending_offset = offset;
      expected_remeasure = !judged || (!held && low) || vote || (remeasure && !remeasured);
      expected_dropped_last = drop;
      expected_timeline_woff = timeline_woff;
      expected_judged_once = expected_judged_once || (!cfg_bus.cfg.manual && judged);
      expected_drained_once = expected_drained_once || (!cfg_bus.cfg.manual && judged && !held);
    end
    if (!stale && seq >= 2) begin
      agc_window_closed = 1'b1;
    end
    if (agc_drop) begin
      agc_drops++;
    end
    if (judged && !stale && held) begin
      held_symbols++;
    end
    if (judged && !stale && !held && low) begin
      low_ratio_drops++;
    end
    if (searched) begin
      searches++;
      if (search_decided && search_known && search_decided_last
          && search_hypothesis_last == search_hypothesis && seq == search_seq_last + 1'b1) begin
        expected_int_valid = 1'b1;
        expected_int_cfo   = 8'(-search_hypothesis);
      end
      search_known           = 1'b1;
      search_decided_last    = search_decided;
      search_hypothesis_last = search_hypothesis;
      search_seq_last        = seq;
    end

    // decision figures
    if (vote && !drop) begin
      preambles_sent++;
    end
    if (correct) begin
      corrections++;
    end
    if (confirmed && !correct) begin
      held_mismatches++;
    end
    if (!vote) begin
      automatic int unsigned second = 0;
      for (int index = 0; index < DY; index++) begin
        if (index != comb && rule_votes[index] > second) begin
          second = rule_votes[index];
        end
      end
      if (comb_decided) begin
        decided_symbols++;
        if (rule_votes[comb] < votes_win_min) begin
          votes_win_min = rule_votes[comb];
        end
        if (second > votes_second_max) begin
          votes_second_max = second;
        end
      end else begin
        undecided_symbols++;
        if (second > 0 && real'(rule_votes[comb]) / second > undecided_ratio_max) begin
          undecided_ratio_max = real'(rule_votes[comb]) / second;
        end
      end
      if (sp_comb >= 0) begin
        automatic int plain = 0;
        for (int index = 1; index < DY; index++) begin
          if (plain_sum[index] > plain_sum[plain]) begin
            plain = index;
          end
        end
        if (plain != sp_comb) begin
          plain_sum_wrong++;
        end
        if (expect_decided && !(comb_decided && comb == sp_comb)) begin
          fail($sformatf(
               "seq %0d: the rule gives comb %0d decided %0d for comb %0d",
               seq,
               comb,
               comb_decided,
               sp_comb
               ));
        end
      end
    end

    // release
    clocks = 1;
    while (!release_bus.valid) begin
      @(negedge clk);
      clocks++;
      if (clocks > 4 * PASS_LIMIT + (searched ? 105 * entry_count + 220 : 0)) begin
        fail($sformatf("seq %0d: no release after %0d clocks", seq, clocks));
        return;
      end
    end
    if (searched && clocks > max_search_clocks) begin
      max_search_clocks = clocks;
    end
    if (!searched && list_gap_percent == 0 && clocks > max_pass_clocks) begin
      max_pass_clocks = clocks;
    end
    if (!searched && list_gap_percent == 0 && clocks > max_pass_clocks_guard[timing.gi128]) begin
      max_pass_clocks_guard[timing.gi128] = clocks;
    end
    if (release_bus.desc !== expected) begin
      fail($sformatf("seq %0d: descriptor %p, expected %p", seq, release_bus.desc, expected));
    end
    if (release_bus.drop !== drop) begin
      fail($sformatf("seq %0d: drop %0d, expected %0d", seq, release_bus.drop, drop));
    end
    if (release_bus.stale !== stale) begin
      fail($sformatf("seq %0d: stale %0d, expected %0d", seq, release_bus.stale, stale));
    end
    released  = release_bus.desc;
    last_drop = release_bus.drop;
    for (int bin = 0; bin < FFT_N; bin++) begin
      if (probe_hits[bin] != expected_hits[bin]) begin
        fail($sformatf(
             "seq %0d: bin %0d read %0d times, expected %0d",
             seq,
             bin,
             probe_hits[bin],
             expected_hits[bin]
             ));
        break;
      end
    end
    if (cp_beats - cp_base != (list_empty ? 0 : entry_count)) begin
      fail($sformatf("seq %0d: %0d CP beats for %0d pilots", seq, cp_beats - cp_base, entry_count));
    end

    // hold off ready at random, then take the descriptor
    while ($urandom_range(99) < ready_gap_percent) @(negedge clk);
    holding           = 1'b0;
    release_bus.ready = 1'b1;
    @(negedge clk);
    release_bus.ready = 1'b0;
    if (release_bus.valid) begin
      fail($sformatf("seq %0d: valid held after the handshake", seq));
    end
    // lock report of a judged symbol, drained or not
    if (lock.sym_valid !== judged) begin
      fail($sformatf("seq %0d: lock report %0d for judged %0d", seq, lock.sym_valid, judged));
    end
    if (judged) begin
      lock_reports++;
      if (lock.sym_seq !== seq || lock.sym_preamble !== vote || lock.sym_gi128 !== timing.gi128
          || lock.sym_cpe_valid !== cpe_valid || lock.sym_cpe !== expected.cpe
          || lock.sym_comb_decided !== (!vote && comb_decided)
          || lock.sym_comb_agree !== (!vote && comb_decided && 2'(comb) == expected.lidx[1:0]))
          begin
        fail($sformatf("seq %0d: lock report differs", seq));
      end
    end
    @(negedge clk);
    if (!drop) begin
      expected_released_seq = seq;
      expected_released_any = 1'b1;
    end
    if (cfg_bus.released_seq !== expected_released_seq
        || cfg_bus.released_any !== expected_released_any) begin
      fail($sformatf("seq %0d: last released %0d %0d, expected %0d %0d", seq,
                     cfg_bus.released_any, cfg_bus.released_seq, expected_released_any,
                     expected_released_seq));
    end
    if (!drop && (cfg_bus.acq_status.lidx !== expected.lidx
        || cfg_bus.acq_status.lmod !== expected.lidx[1:0]
        || cfg_bus.acq_status.preamble_last !== expected.preamble)) begin
      fail($sformatf("seq %0d: status %p", seq, cfg_bus.acq_status));
    end
    if (cfg_bus.acq_status.int_valid !== expected_int_valid
        || cfg_bus.acq_status.int_cfo !== expected_int_cfo) begin
      fail($sformatf(
           "seq %0d: integer offset status %p, expected %0d %0d",
           seq,
           cfg_bus.acq_status,
           expected_int_valid,
           expected_int_cfo
           ));
    end
    repeat ($urandom_range(20)) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic clear_expected();
    expected_lidx_known    = 1'b0;
    expected_seq_known     = 1'b0;
    expected_pending       = 1'b0;
    expected_int_valid     = 1'b0;
    expected_int_cfo       = '0;
    search_known           = 1'b0;
    expected_remeasure     = 1'b1;
    expected_dropped_last  = 1'b0;
    expected_timeline_woff = '0;
    expected_judged_once   = 1'b0;
    expected_drained_once  = 1'b0;
    ratio_known            = 1'b0;
    ratio_seq              = '0;
    ratio_low              = 1'b0;
  endtask

  // Kept through restarts, cleared by the reset
  seq_t expected_released_seq = '0;
  logic expected_released_any = 1'b0;
  logic agc_window_closed = 1'b0;

  task automatic apply_reset();
    rst_n = 1'b0;
    clear_expected();
    expected_released_seq = '0;
    expected_released_any = 1'b0;
    agc_window_closed     = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned preambles_sent;

  // ---------------------------------------------------------------------------
  // Symbol server
  // ---------------------------------------------------------------------------

  // Every symbol runs through this one call of run_symbol, so the simulator
  // does not expand the task at each call site of the tests.
  logic        request_pending;
  seq_t        request_seq;
  logic        request_cps;
  int          request_ingress;
  logic        request_cpe;
  int unsigned request_list;
  int          request_sp;
  logic        request_tone;

  initial begin
    request_pending = 1'b0;
    forever begin
      wait (request_pending);
      run_symbol(request_seq, request_cps, request_ingress, request_cpe, request_list, request_sp,
                 request_tone);
      request_pending = 1'b0;
    end
  end

  task automatic submit(input seq_t seq, input logic cps_present, input int ingress_entry,
                        input logic cpe_valid, input int unsigned list_size, input int sp_comb,
                        input logic sp_tone);
    request_seq     = seq;
    request_cps     = cps_present;
    request_ingress = ingress_entry;
    request_cpe     = cpe_valid;
    request_list    = list_size;
    request_sp      = sp_comb;
    request_tone    = sp_tone;
    request_pending = 1'b1;
    wait (!request_pending);
  endtask

  // ---------------------------------------------------------------------------
  // Transmitted frame
  // ---------------------------------------------------------------------------
  typedef enum {
    TX_DATA,      // CPs and scattered pilots
    TX_PREAMBLE,  // neither
    TX_SPOILED,   // data symbol whose CPs are lost
    TX_MISSED,    // preamble that shows CPs
    TX_NOISE,     // data symbol whose scattered pilots are lost
    TX_SPLIT      // data symbol, three groups in five on the comb after its own
  } tx_kind_e;

  int unsigned tx_l;
  seq_t        tx_seq;

  task automatic window(input carrier_t start, input longint low, input longint high);
    cfg_bus.cfg.window_start = start;
    cfg_bus.cfg.kmin         = CARRIER_W'(low);
    cfg_bus.cfg.kmax         = CARRIER_W'(high);
    apply_reset();
    tx_l   = cfg_bus.cfg.manual ? cfg_bus.cfg.man_lmod : 0;
    tx_seq = '0;
  endtask

  // One symbol of the frame. With check set, a data symbol must leave with
  // the l mod Dy it was sent with.
  task automatic tx_symbol(input tx_kind_e kind, input logic check = 1'b1);
    int unsigned l;
    l = tx_l;
    split_comb = (kind == TX_SPLIT) ? int'(l % DY) : -1;
    if (kind == TX_SPLIT) begin
      l = l + 1;
    end
    submit(tx_seq, kind inside {TX_DATA, TX_MISSED, TX_NOISE, TX_SPLIT}, -1, 1'b0, NUM_CP,
           (kind inside {TX_DATA, TX_SPOILED, TX_SPLIT}) ? int'(l % DY) : SP_NONE, 1'b0);
    split_comb = -1;
    l = tx_l;
    tx_seq++;
    tx_l = (kind == TX_PREAMBLE || kind == TX_MISSED) ? 0 : tx_l + 1;
    if (check && (kind inside {TX_DATA, TX_NOISE, TX_SPLIT}) && released.lidx[1:0] != 2'(l)) begin
      fail($sformatf("seq %0d: l mod 4 is %0d, sent %0d", released.seq, released.lidx[1:0], l % DY
           ));
    end
  endtask

  // Restart from the sequencer, which closes the release until FRAME again
  task automatic restart();
    @(negedge clk);
    cfg_bus.restart      = 1'b1;
    cfg_bus.release_open = 1'b0;
    cfg_bus.drain_open   = 1'b0;
    @(negedge clk);
    cfg_bus.restart = 1'b0;
    clear_expected();
    if (cfg_bus.acq_status !== '0) begin
      fail($sformatf("status %p kept through the restart", cfg_bus.acq_status));
    end
  endtask

  task automatic expect_drop(input logic value);
    if (last_drop !== value) begin
      fail($sformatf("seq %0d: drop %0d, expected %0d", released.seq, last_drop, value));
    end
  endtask

  task automatic expect_flush(input logic value);
    if (released.flush !== value) begin
      fail($sformatf("seq %0d: flush %0d, expected %0d", released.seq, released.flush, value));
    end
  endtask

  task automatic symbol(input seq_t seq, input logic preamble, input int ingress_entry = -1,
                        input logic cpe_valid = 1'b0, input int unsigned list_size = NUM_CP,
                        input int sp_comb = SP_COUNTED, input logic sp_tone = 1'b0);
    submit(seq, !preamble, ingress_entry, cpe_valid, list_size, sp_comb, sp_tone);
  endtask

  initial begin
    errors                         = 0;
    max_pass_clocks                = 0;
    max_search_clocks              = 0;
    old_run_symbols                = 0;
    searches                       = 0;
    lock_reports                   = 0;
    max_pass_clocks_guard          = '{0, 0};
    data_level                     = DATA_LEVEL;
    expect_decided                 = 1'b1;
    released                       = '0;
    corrections                    = 0;
    held_mismatches                = 0;
    decided_symbols                = 0;
    undecided_symbols              = 0;
    votes_win_min                  = GROUP_MAX;
    votes_second_max               = 0;
    undecided_ratio_max            = 0.0;
    plain_sum_wrong                = 0;
    tx_l                           = 0;
    split_comb                     = -1;
    corner_pilots                  = 0;
    tx_seq                         = '0;
    preambles_sent                 = 0;
    holding                        = 1'b0;
    list_gap_percent               = 0;
    ready_gap_percent              = 0;
    entry_count                    = 0;
    list_empty                     = 1'b0;
    release_bus.done               = 1'b0;
    release_bus.done_desc          = '0;
    release_bus.done_exponent      = '0;
    release_bus.ready              = 1'b0;
    loop.cpe_valid                 = 1'b0;
    loop.cpe                       = '0;
    loop.nco_word                  = '0;
    loop.step_corr                 = '0;
    loop.slip_valid                = 1'b0;
    loop.slip_late                 = 1'b0;
    cfg_bus.cfg                    = '0;
    cfg_bus.cfg.enable             = 1'b1;
    cfg_bus.cfg.window_start       = WINDOW_DEFAULT;
    cfg_bus.cfg.kmin               = WINDOW_DEFAULT;
    cfg_bus.cfg.kmax               = WINDOW_DEFAULT + KL1 - 1;
    cfg_bus.cfg.manual             = 1'b1;
    cfg_bus.cfg.man_lmod           = 2'd2;
    cfg_bus.cfg.preamble_threshold = THRESHOLD;
    cfg_bus.seq_state              = SEQ_LOCKED;
    cfg_bus.loops_open             = 1'b1;
    cfg_bus.restart                = 1'b0;
    cfg_bus.release_open           = 1'b1;
    cfg_bus.release_from           = '0;
    cfg_bus.drain_open             = 1'b1;
    cfg_bus.drain_from             = '0;
    cfg_bus.run_framed             = 1'b1;
    cfg_bus.cfg.guard_threshold    = GUARD_THRESHOLD;
    lock.ratio_valid               = 1'b0;
    lock.ratio_seq                 = '0;
    lock.ratio                     = '0;
    held_symbols                   = 0;
    low_ratio_drops                = 0;
    agc_drops                      = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "acq_release";
    end
    if (!$value$plusargs("gi128=%d", guard_select)) begin
      guard_select = -1;
    end
    apply_reset();

    case (test_name)
      // lidx across preambles, flush after a gap, CPE and descriptor fields
      "acq_release": begin
        symbol(16'd0, 1'b0);
        symbol(16'd1, 1'b0, -1, 1'b1);
        symbol(16'd2, 1'b0);
        symbol(16'd3, 1'b1);
        symbol(16'd4, 1'b0, -1, 1'b1);
        symbol(16'd5, 1'b0);
        symbol(16'd7, 1'b0);
        symbol(16'd8, 1'b1);
        symbol(16'd9, 1'b1);
        symbol(16'd10, 1'b0);
        symbol(16'hffff, 1'b0);
        symbol(16'd0, 1'b0);
        for (int n = 1; n < 8; n++) begin
          symbol(SEQ_W'(n), 1'b0);
        end
      end
      // one strong pilot on a preamble, and on a data symbol
      "acq_ingress": begin
        symbol(16'd0, 1'b0, 0);
        symbol(16'd1, 1'b1, 0);
        symbol(16'd2, 1'b1, 0);
        symbol(16'd3, 1'b0, 0);
        symbol(16'd4, 1'b1, 0);
        symbol(16'd5, 1'b0, 0);
      end
      // CP list gaps, ready held off, short and empty lists, reset in mid-pass
      "acq_flow": begin
        list_gap_percent  = 40;
        ready_gap_percent = 90;
        for (int n = 0; n < 12; n++) begin
          symbol(SEQ_W'(n), 1'($urandom_range(1)), -1, 1'($urandom_range(1)), $urandom_range(
                 1, NUM_CP));
        end
        symbol(16'd12, 1'b0, -1, 1'b0, 0);
        symbol(16'd13, 1'b0, -1, 1'b0, 1);
        symbol(16'd14, 1'b1, -1, 1'b0, 2);
        // reset while a pass runs, then a symbol in the first clock after it
        make_list(NUM_CP);
        cp_base     = cp_beats;
        current_seq = '0;
        @(negedge clk);
        holding               = 1'b1;
        release_bus.done      = 1'b1;
        release_bus.done_desc = '0;
        @(negedge clk);
        release_bus.done = 1'b0;
        repeat (40) @(negedge clk);
        rst_n   = 1'b0;
        holding = 1'b0;
        clear_expected();
        expected_released_seq = '0;
        expected_released_any = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        if (release_bus.valid || probe.req || cplist.ready) begin
          fail("outputs active after reset");
        end
        // let the list model finish the cut pass
        repeat (100) @(negedge clk);
        cfg_bus.cfg.man_lmod = 2'd1;
        list_gap_percent = 0;
        symbol(16'd20, 1'b0);
        symbol(16'd21, 1'b0);
      end
      // a data symbol with lost CPs taken for a preamble, three offsets
      "acq_sp_wrong_l": begin
        cfg_bus.cfg.manual = 1'b0;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        // the first decided comb after the reset sets l at once
        tx_symbol(TX_DATA);
        for (int round = 0; round < 3; round++) begin
          automatic int offset = (round + 1) % DY;
          tx_symbol(TX_PREAMBLE);
          repeat (round) tx_symbol(TX_DATA);
          tx_symbol(TX_SPOILED, 1'b0);
          tx_symbol(TX_DATA);
          expect_flush(1'b1);
          for (int n = 0; n < 4; n++) begin
            tx_symbol(TX_DATA);
            expect_flush(1'b0);
          end
          if (offset == 0) begin
            fail("round without an offset");
          end
        end
        tx_symbol(TX_PREAMBLE);
        tx_symbol(TX_DATA);
        expect_flush(1'b0);
        tx_symbol(TX_DATA);
        if (corrections != 3) begin
          fail($sformatf("%0d corrections for 3", corrections));
        end
      end
      // a preamble that keeps its CPs counts as data, offsets 3, 2, 1 and 0
      "acq_sp_missed_preamble": begin
        cfg_bus.cfg.manual = 1'b0;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        tx_symbol(TX_DATA);
        for (int round = 0; round < 4; round++) begin
          automatic int offset = (DY - (round + 1) % DY) % DY;
          tx_symbol(TX_PREAMBLE);
          repeat (round) tx_symbol(TX_DATA);
          tx_symbol(TX_MISSED, 1'b0);
          if (released.preamble || released.lidx[1:0] != 2'(round)) begin
            fail($sformatf("seq %0d: missed preamble left as %p", released.seq, released));
          end
          if (round == 0) begin
            // still measuring after the preamble just before
            tx_symbol(TX_DATA);
            expect_flush(offset != 0);
            tx_symbol(TX_DATA);
            expect_flush(1'b0);
          end else begin
            tx_symbol(TX_DATA, offset == 0);
            expect_flush(1'b0);
            tx_symbol(TX_DATA);
            expect_flush(offset != 0);
          end
          for (int n = 0; n < 3; n++) begin
            tx_symbol(TX_DATA);
            expect_flush(1'b0);
          end
        end
        if (corrections != 3) begin
          fail($sformatf("%0d corrections for 3", corrections));
        end
      end
      // one full-scale tone on another comb at a low signal level
      "acq_sp_ingress": begin
        cfg_bus.cfg.manual = 1'b0;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        data_level = DATA_LEVEL / 8;
        for (int n = 0; n < 16; n++) begin
          submit(tx_seq, 1'b1, (n % 4 == 3) ? 0 : -1, 1'b0, NUM_CP, int'(tx_l % DY), 1'b1);
          if (released.lidx[1:0] != 2'(tx_l) || released.flush != (n == 0)) begin
            fail($sformatf("seq %0d: tone moved the comb, %p", released.seq, released));
          end
          tx_seq++;
          tx_l++;
        end
        if (corrections != 0) begin
          fail($sformatf("%0d corrections", corrections));
        end
      end
      // no scattered pilots, a broken pair of mismatches, a gap between them
      "acq_sp_noise": begin
        cfg_bus.cfg.manual = 1'b0;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        for (int n = 0; n < 8; n++) begin
          tx_symbol(TX_NOISE);
        end
        // a comb ahead by one in 60 % of the groups is below the ratio
        expect_decided = 1'b0;
        for (int n = 0; n < 4; n++) begin
          tx_symbol(TX_SPLIT);
        end
        expect_decided = 1'b1;
        if (undecided_symbols != 12) begin
          fail($sformatf("%0d of 12 symbols undecided", undecided_symbols));
        end
        // mismatch, undecided, mismatch, mismatch
        tx_symbol(TX_PREAMBLE);
        tx_symbol(TX_DATA);
        tx_symbol(TX_DATA);
        tx_symbol(TX_MISSED, 1'b0);
        tx_symbol(TX_DATA, 1'b0);
        tx_symbol(TX_NOISE, 1'b0);
        tx_symbol(TX_DATA, 1'b0);
        expect_flush(1'b0);
        tx_symbol(TX_DATA);
        expect_flush(1'b1);
        // mismatch, then a gap: l is counted over the gap and measured again
        // on the first data symbol after it
        tx_symbol(TX_PREAMBLE);
        tx_symbol(TX_DATA);
        tx_symbol(TX_MISSED, 1'b0);
        tx_symbol(TX_DATA, 1'b0);
        expect_flush(1'b0);
        tx_seq++;
        tx_l++;
        tx_symbol(TX_DATA);
        expect_flush(1'b1);
        tx_symbol(TX_DATA);
        expect_flush(1'b0);
        tx_symbol(TX_DATA);
        expect_flush(1'b0);
        if (corrections != 2) begin
          fail($sformatf("%0d corrections for 2", corrections));
        end
      end
      // drops before FRAME, the first released symbol, a restart
      "acq_drop_restart": begin
        cfg_bus.cfg.manual   = 1'b0;
        cfg_bus.release_open = 1'b0;
        cfg_bus.drain_open   = 1'b0;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        tx_l = 2;
        for (int n = 0; n < 4; n++) begin
          tx_symbol((n == 2) ? TX_PREAMBLE : TX_DATA, 1'b0);
          expect_drop(1'b1);
        end
        if (!cfg_bus.acq_status.int_valid) begin
          fail("integer offset not confirmed");
        end
        cfg_bus.release_from = 16'd5;
        cfg_bus.release_open = 1'b1;
        cfg_bus.drain_from   = 16'd5;
        cfg_bus.drain_open   = 1'b1;
        tx_symbol(TX_DATA, 1'b0);
        expect_drop(1'b1);
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        expect_flush(1'b1);
        for (int n = 0; n < 3; n++) begin
          tx_symbol(TX_DATA);
          expect_flush(1'b0);
        end
        tx_symbol(TX_PREAMBLE);
        tx_symbol(TX_DATA);
        expect_flush(1'b0);
        restart();
        // two symbols of the old run reach the pass before the new run frames
        cfg_bus.run_framed = 1'b0;
        for (int n = 0; n < 2; n++) begin
          tx_symbol(TX_DATA, 1'b0);
          expect_drop(1'b1);
        end
        cfg_bus.run_framed = 1'b1;
        tx_seq = '0;
        tx_l = 7;
        for (int n = 0; n < 3; n++) begin
          tx_symbol(TX_DATA, 1'b0);
          expect_drop(1'b1);
        end
        // release_from behind the sequence number, as after a long run
        cfg_bus.release_from = 16'hFFFE;
        cfg_bus.release_open = 1'b1;
        cfg_bus.drain_from   = 16'hFFFE;
        cfg_bus.drain_open   = 1'b1;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        expect_flush(1'b1);
        tx_symbol(TX_DATA);
        expect_flush(1'b0);
        // a release_from ahead by more than half the range is behind
        restart();
        tx_seq = 16'd10;
        cfg_bus.release_from = 16'd10 + 16'h8000;
        cfg_bus.release_open = 1'b1;
        cfg_bus.drain_from   = 16'd10;
        cfg_bus.drain_open   = 1'b1;
        tx_symbol(TX_DATA, 1'b0);
        expect_drop(1'b1);
        cfg_bus.release_from = 16'd11;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        cfg_bus.release_from = 16'd1000;
        cfg_bus.drain_from   = 16'd1000;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
      end
      // judged symbols held back before R, then drops for a low ratio
      "acq_hold_ratio": begin
        cfg_bus.cfg.manual   = 1'b0;
        cfg_bus.release_open = 1'b0;
        cfg_bus.drain_open   = 1'b0;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        tx_l = 1;
        for (int n = 0; n < 3; n++) begin
          tx_symbol(TX_DATA, 1'b0);
          expect_drop(1'b1);
        end
        if (lock_reports != 0) begin
          fail("lock report before F");
        end

        // judged from F = 3, the first decided comb sets l
        cfg_bus.release_from = 16'd3;
        cfg_bus.release_open = 1'b1;
        tx_symbol(TX_DATA);
        expect_drop(1'b1);
        tx_symbol(TX_DATA);
        expect_drop(1'b1);

        // a preamble vote sets the remeasure flag even while held, so the
        // data symbol after a spoiled one takes its comb at once
        tx_symbol(TX_SPOILED, 1'b0);
        tx_symbol(TX_DATA);
        expect_drop(1'b1);
        expect_flush(1'b1);

        // a held data symbol leaves the flag alone, so after a missed
        // preamble the mismatch needs the two-symbol confirmation
        tx_symbol(TX_MISSED, 1'b0);
        tx_symbol(TX_DATA, 1'b0);
        if (released.lidx[1:0] == 2'(tx_l - 1)) begin
          fail($sformatf("seq %0d: held symbol measured l again", released.seq));
        end
        tx_symbol(TX_DATA);
        expect_drop(1'b1);
        expect_flush(1'b1);
        if (lock_reports != 7) begin
          fail($sformatf("%0d lock reports for 7 held symbols", lock_reports));
        end

        // FILL entered at L = 10 with a hold of 2, the ratio of a held symbol
        // is low
        cfg_bus.drain_from = 16'd12;
        cfg_bus.drain_open = 1'b1;
        tx_symbol(TX_DATA);
        expect_drop(1'b1);
        next_ratio = int'(GUARD_THRESHOLD) - 1;
        tx_symbol(TX_DATA);
        expect_drop(1'b1);
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        expect_flush(1'b1);
        tx_symbol(TX_PREAMBLE);
        expect_drop(1'b0);
        expect_flush(1'b0);

        // low ratios from R on, at the threshold, for another symbol, and none
        next_ratio = int'(GUARD_THRESHOLD) - 1;
        tx_symbol(TX_DATA);
        expect_drop(1'b1);
        next_ratio = int'(GUARD_THRESHOLD);
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        expect_flush(1'b1);
        next_ratio = 0;
        next_ratio_seq = int'(tx_seq) + 1;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        expect_flush(1'b0);
        tx_symbol(TX_DATA);
        expect_drop(1'b1);
        next_ratio = 65535;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);

        // lost signal: preambles voted on noise with ratio 0, then a data
        // symbol with the wrong counted l whose ratio is still 0
        for (int n = 0; n < 3; n++) begin
          next_ratio = 0;
          tx_symbol(TX_PREAMBLE);
          expect_drop(1'b1);
        end
        next_ratio = 0;
        tx_symbol(TX_DATA, 1'b0);
        expect_drop(1'b1);
        // the signal is back: the first decided comb sets l at once
        tx_l = 3;
        next_ratio = 60000;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        expect_flush(1'b1);
        tx_symbol(TX_DATA);
        expect_flush(1'b0);

        // R far behind after a long run: every later symbol drains
        cfg_bus.drain_from = tx_seq + 16'h8000;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);

        // a restart clears the ratio copy and closes F and R again
        next_ratio = 0;
        next_ratio_seq = 2;
        tx_symbol(TX_DATA);
        restart();
        tx_seq = '0;
        tx_l = 0;
        tx_symbol(TX_DATA, 1'b0);
        expect_drop(1'b1);
        cfg_bus.release_from = 16'd1;
        cfg_bus.release_open = 1'b1;
        cfg_bus.drain_from   = 16'd1;
        cfg_bus.drain_open   = 1'b1;
        tx_symbol(TX_DATA);
        tx_symbol(TX_DATA);
        expect_drop(1'b0);

        // manual mode ignores F, R and the ratio
        cfg_bus.cfg.manual = 1'b1;
        cfg_bus.release_open = 1'b0;
        cfg_bus.drain_open = 1'b0;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        next_ratio = 0;
        tx_symbol(TX_DATA);
        expect_drop(1'b0);
        if (held_symbols != 9 || low_ratio_drops != 6) begin
          fail($sformatf("%0d held symbols and %0d low-ratio drops, expected 9 and 6",
                         held_symbols, low_ratio_drops));
        end
      end
      // manual mode: confirmed mismatches leave l on its count
      // clean 4096-QAM corner points beside 17 of the 30 pilots, reset threshold
      "acq_vote_qam4096": begin
        reset_word = cpd_regs_pkg::cfg_reset(cpd_regs_pkg::IDX_ACQ_THRESH);
        cfg_bus.cfg.preamble_threshold = reset_word[15:0];
        symbol(16'd0, 1'b1);
        symbol(16'd1, 1'b0);
        corner_pilots = 17;
        symbol(16'd2, 1'b0);
        if (!corner_vote_at_4) begin
          fail("corner points give no preamble vote at 4.0");
        end
        if (released.preamble) begin
          fail($sformatf("threshold 0x%04h: data symbol voted a preamble", reset_word[15:0]));
        end
        corner_pilots = 0;
        symbol(16'd3, 1'b0);
      end
      "acq_sp_manual": begin
        cfg_bus.cfg.man_lmod = 2'd2;
        window(WINDOW_DEFAULT, WINDOW_DEFAULT, WINDOW_DEFAULT + KL1 - 1);
        tx_l = 0;
        for (int n = 0; n < 6; n++) begin
          tx_symbol(TX_DATA, 1'b0);
          if (released.lidx != LIDX_W'(2 + n) || released.flush != (n == 0)) begin
            fail($sformatf("seq %0d: manual l not held, %p", released.seq, released));
          end
        end
        tx_symbol(TX_PREAMBLE);
        tx_symbol(TX_DATA);
        tx_symbol(TX_SPOILED, 1'b0);
        for (int n = 0; n < 5; n++) begin
          tx_symbol(TX_DATA, 1'b0);
          if (released.lidx != LIDX_W'(n) || released.flush) begin
            fail($sformatf("seq %0d: manual l not held, %p", released.seq, released));
          end
        end
        tx_symbol(TX_PREAMBLE);
        for (int n = 0; n < 3; n++) begin
          tx_symbol(TX_DATA);
          expect_flush(1'b0);
        end
        if (corrections != 0 || held_mismatches != 5) begin
          fail($sformatf(
               "%0d corrections and %0d held mismatches, expected 0 and 5",
               corrections,
               held_mismatches
               ));
        end
      end
      // window origins, Kmin and Kmax inside the window, a narrow signal
      "acq_sp_geometry": begin
        longint starts[8];
        longint lows[8];
        longint highs[8];
        logic decides[8];
        starts = '{3408, 100000, 480005, 1045000, 0, 0, 777781, 96};
        for (int index = 0; index < 8; index++) begin
          if (starts[index] == 0) begin
            starts[index] = $urandom_range(1045000, 96);
          end
          lows[index]    = starts[index];
          highs[index]   = starts[index] + KL1 - 1;
          decides[index] = 1'b1;
        end
        lows[2]    = starts[2] + 700;
        highs[2]   = starts[2] + 2900;
        lows[4]    = starts[4] - 500;
        highs[4]   = starts[4] + 1500;
        lows[5]    = starts[5] + 2000;
        highs[5]   = starts[5] + 4000;
        lows[6]    = starts[6] + 1000;
        highs[6]   = starts[6] + 1180;
        decides[6] = 1'b0;
        lows[7]    = starts[7] + KL1 + 10;
        highs[7]   = starts[7] + KL1 + 900;
        decides[7] = 1'b0;
        for (int index = 0; index < 8; index++) begin
          cfg_bus.cfg.man_lmod = 2'(index);
          expect_decided = decides[index];
          window(carrier_t'(starts[index]), lows[index], highs[index]);
          // a signal without CPs cannot show a preamble, so it gets none
          for (int n = 0; n < 10; n++) begin
            tx_symbol((n == 5 && decides[index]) ? TX_PREAMBLE : TX_DATA);
          end
        end
        if (corrections != 0) begin
          fail($sformatf("%0d corrections", corrections));
        end
      end
      // manual mode with the AGC gears: symbols framed before output 5120 are dropped
      "acq_manual_agc_drop": begin
        int unsigned timings   [8] = '{62, 959, 960, 991, 992, 5119, 5120, 62};
        logic        guards    [8] = '{0, 0, 0, 1, 1, 0, 0, 0};
        logic        geared    [8] = '{1, 1, 1, 1, 1, 1, 1, 0};
        int unsigned drops_of  [8] = '{2, 2, 1, 2, 1, 1, 0, 0};
        int unsigned total;
        int unsigned events_before;
        total = 0;
        for (int run = 0; run < 8; run++) begin
          cfg_bus.cfg.man_timing       = TIMING_W'(timings[run]);
          cfg_bus.cfg.gi128            = guards[run];
          cfg_bus.cfg.man_lmod         = 2'd1;
          cfg_bus.fe_status.agc_geared = geared[run];
          apply_reset();
          for (int n = 0; n < 4; n++) begin
            symbol(SEQ_W'(n), 1'b0);
            expect_drop(n < int'(drops_of[run]));
            if (released.lidx != LIDX_W'(1 + n)) begin
              fail($sformatf("MAN_TIMING %0d seq %0d: l %0d, expected %0d", timings[run], n,
                             released.lidx, 1 + n));
            end
            expect_flush(n == 0);
          end
          total += drops_of[run];

          // a count that wraps after symbol 2 never drops again
          symbol(16'hffff, 1'b0);
          symbol(16'd0, 1'b0);
          expect_drop(1'b0);
          symbol(16'd1, 1'b0);
          expect_drop(1'b0);
        end

        // a dropped preamble at symbol 0 raises no PREAMBLE event and still restarts l
        cfg_bus.cfg.man_timing       = TIMING_W'(62);
        cfg_bus.cfg.gi128            = 1'b0;
        cfg_bus.fe_status.agc_geared = 1'b1;
        apply_reset();
        events_before = preamble_events;
        symbol(16'd0, 1'b1);
        expect_drop(1'b1);
        symbol(16'd1, 1'b0);
        expect_drop(1'b1);
        symbol(16'd2, 1'b0);
        expect_drop(1'b0);
        if (released.lidx != LIDX_W'(1)) begin
          fail($sformatf("seq 2 after a dropped preamble: l %0d, expected 1", released.lidx));
        end
        if (preamble_events != events_before) begin
          fail("PREAMBLE event raised by a dropped preamble");
        end
        total += 2;
        cfg_bus.fe_status.agc_geared = 1'b0;
        if (agc_drops != total) begin
          fail($sformatf("%0d AGC drops, expected %0d", agc_drops, total));
        end
        $display("FIGURE acq_manual_agc_drops %0d", agc_drops);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    repeat (10) @(negedge clk);
    if (preamble_events != preambles_sent) begin
      fail($sformatf("%0d preamble events for %0d preambles", preamble_events, preambles_sent));
    end
    if (max_pass_clocks > 0) begin
      $display("FIGURE acq_probe_pass_clocks %0d", max_pass_clocks);
      if (max_pass_clocks > PASS_LIMIT) begin
        fail($sformatf("probe pass took %0d clocks", max_pass_clocks));
      end
    end
    for (int guard = 0; guard < 2; guard++) begin
      if (max_pass_clocks_guard[guard] > 0) begin
        $display("FIGURE acq_probe_pass_clocks_gi%0d %0d", guard ? 128 : 64,
                 max_pass_clocks_guard[guard]);
      end
    end
    if (max_search_clocks > 0) begin
      $display("FIGURE acq_search_pass_clocks %0d", max_search_clocks);
    end
    $display("FIGURE acq_searched_symbols %0d", searches);
    $display("FIGURE acq_lock_reports %0d", lock_reports);
    $display("FIGURE acq_old_run_symbols %0d", old_run_symbols);
    $display("FIGURE acq_held_symbols %0d", held_symbols);
    $display("FIGURE acq_low_ratio_drops %0d", low_ratio_drops);
    $display("FIGURE acq_sp_corrections %0d", corrections);
    $display("FIGURE acq_sp_held_mismatches %0d", held_mismatches);
    $display("FIGURE acq_sp_decided_symbols %0d", decided_symbols);
    $display("FIGURE acq_sp_undecided_symbols %0d", undecided_symbols);
    if (decided_symbols > 0) begin
      $display("FIGURE acq_sp_votes_win_min %0d", votes_win_min);
      $display("FIGURE acq_sp_votes_second_max %0d", votes_second_max);
    end
    if (undecided_symbols > 0) begin
      $display("FIGURE acq_sp_undecided_ratio_max %0.2f", undecided_ratio_max);
    end
    if (test_name == "acq_sp_ingress") begin
      $display("FIGURE acq_sp_plain_sum_wrong %0d", plain_sum_wrong);
    end
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL %s: watchdog after %0d clocks", test_name, WATCHDOG_CLOCKS);
    $finish;
  end

endmodule
