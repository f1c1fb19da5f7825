// =============================================================================
// cpd_acq.sv : probe pass, preamble decision and symbol release
// =============================================================================

module cpd_acq
  import cpd_pkg::*;
#(
    parameter int unsigned CPE_WAIT = 32
) (
    input logic              clk,
    input logic              rst_n,
          cpd_cfg_if.acq     cfg_bus,
          cpd_release_if.acq release_bus,
          cpd_probe_if.acq   probe,
          cpd_cplist_if.acq  cplist,
          cpd_cp_if.acq      cp,
          cpd_loop_if.acq    loop,
          cpd_lock_if.acq    lock
);

  // ---------------------------------------------------------------------------
  // Constants and states
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned WAIT_W = $clog2(CPE_WAIT + 1);
  localparam bin_t BIN_BASE = BIN_W'(FFT_N - SPAN_HALF);

  localparam logic [1:0] ROLE_BELOW = 2'd0;
  localparam logic [1:0] ROLE_ABOVE = 2'd2;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_LIST    = 3'd1,
    ST_VOTE    = 3'd2,
    ST_COMB    = 3'd3,
    ST_CPE     = 3'd4,
    ST_RELEASE = 3'd5,
    ST_SEARCH  = 3'd6
  } state_e;

  state_e                    state;

  // ---------------------------------------------------------------------------
  // Pass sequencer
  // ---------------------------------------------------------------------------
  timing_desc_t              timing;
  logic         [ EXP_W-1:0] exponent;
  logic                      list_done;
  logic                      probe_busy;
  logic                      vote_done;
  logic                      pass_probed;
  logic                      preamble;
  logic                      comb_start;
  logic                      comb_done;
  logic                      search_on;
  logic                      pass_stale;
  logic                      search_start;
  logic                      search_done;
  logic         [WAIT_W-1:0] wait_count;
  logic                      decide;
  logic                      release_taken;

  assign release_taken = release_bus.valid && release_bus.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      wait_count <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (release_bus.done) begin
            state <= ST_LIST;
          end
        end
        ST_LIST: begin
          if (list_done && !probe_busy) begin
            state <= ST_VOTE;
          end
        end
        ST_VOTE: begin
          // An empty list issues no probe, so no vote will land
          if (vote_done || !pass_probed) begin
            wait_count <= '0;
            if (!preamble) begin
              state <= ST_COMB;
            end else begin
              state <= search_on ? ST_SEARCH : ST_CPE;
            end
          end
        end
        ST_COMB: begin
          if (comb_done) begin
            state <= search_on ? ST_SEARCH : ST_CPE;
          end
        end
        ST_SEARCH: begin
          if (search_done) begin
            state <= ST_CPE;
          end
        end
        ST_CPE: begin
          wait_count <= wait_count + 1'b1;
          if (decide) begin
            state <= ST_RELEASE;
          end
        end
        ST_RELEASE: begin
          if (release_taken) begin
            state <= ST_IDLE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // CPE_WAIT counts from the last vote or comb result and must cover CPE_LATENCY
  assign decide = (state == ST_CPE) && (wait_count == WAIT_W'(CPE_WAIT));

  always_ff @(posedge clk) begin
    if ((state == ST_IDLE) && release_bus.done) begin
      timing   <= release_bus.done_desc;
      exponent <= release_bus.done_exponent;
    end
  end

  // A symbol framed before a restart belongs to the old run. Its pass runs to
  // the end, because the engine waits for the release, but it is dropped and
  // leaves the new run's state alone. Such symbols reach the pass before the
  // new run frames its first symbol.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_stale <= 1'b0;
    end else if (cfg_bus.restart) begin
      pass_stale <= 1'b1;
    end else if ((state == ST_IDLE) && release_bus.done) begin
      pass_stale <= !cfg_bus.cfg.manual && !cfg_bus.run_framed;
    end
  end

  // ---------------------------------------------------------------------------
  // CP list and probe issue
  // ---------------------------------------------------------------------------

  // Each list entry gives three probes on consecutive clocks: the bin below
  // the pilot, the pilot and the bin above. The next entry is taken with the
  // third probe, so the port carries one request every clock.
  logic        list_start;
  logic        list_take;
  logic        entry_valid;
  logic  [1:0] entry_role;
  span_t       entry_span;
  bin_t        entry_bin;
  logic        entry_sign;
  logic        entry_first;
  logic        entry_last;
  logic        first_pending;

  assign list_start = (state == ST_IDLE) && release_bus.done;
  assign cplist.ready = (state == ST_LIST) && !list_done
      && (!entry_valid || (entry_role == ROLE_ABOVE));
  assign list_take = cplist.valid && cplist.ready;
  assign probe_busy = entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cplist.start  <= 1'b0;
      list_done     <= 1'b0;
      entry_valid   <= 1'b0;
      entry_role    <= ROLE_BELOW;
      first_pending <= 1'b0;
      pass_probed   <= 1'b0;
    end else begin
      cplist.start <= list_start;

      if (list_start) begin
        list_done     <= 1'b0;
        first_pending <= 1'b1;
        pass_probed   <= 1'b0;
      end else if (list_take && cplist.last) begin
        list_done <= 1'b1;
      end

      if (list_take && !cplist.empty) begin
        pass_probed   <= 1'b1;
        entry_valid   <= 1'b1;
        entry_role    <= ROLE_BELOW;
        first_pending <= 1'b0;
      end else if (entry_valid && (entry_role == ROLE_ABOVE)) begin
        entry_valid <= 1'b0;
      end else if (entry_valid) begin
        entry_role <= entry_role + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_take) begin
      entry_span  <= cplist.span;
      entry_bin   <= BIN_W'(cplist.span) + BIN_BASE;
      entry_sign  <= cplist.sign;
      entry_first <= first_pending;
      entry_last  <= cplist.last;
    end
  end

  bin_t cp_bin;

  always_comb begin
    unique case (entry_role)
      ROLE_BELOW: cp_bin = entry_bin - 1'b1;
      ROLE_ABOVE: cp_bin = entry_bin + 1'b1;
      default:    cp_bin = entry_bin;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Responses and vote
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] cp_count;
  logic [COUNT_W-1:0] pass_count;

  cpd_acq_vote #(
      .LATENCY(probe.PROBE_LATENCY)
  ) u_vote (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (list_start),
      .threshold  (cfg_bus.cfg.preamble_threshold),
      .seq        (timing.seq),
      .issue_valid(entry_valid),
      .issue_role (entry_role),
      .issue_span (entry_span),
      .issue_sign (entry_sign),
      .issue_first(entry_first),
      .issue_last (entry_last),
      .rsp_valid  (probe.rsp_valid),
      .rsp_i      (probe.rsp_i),
      .rsp_q      (probe.rsp_q),
      .cp_valid   (cp.valid),
      .cp_first   (cp.first),
      .cp_last    (cp.last),
      .cp_span    (cp.span),
      .cp_i       (cp.i),
      .cp_q       (cp.q),
      .cp_sign    (cp.sign),
      .cp_seq     (cp.seq),
      .vote_done  (vote_done),
      .cp_count   (cp_count),
      .pass_count (pass_count)
  );

  // ---------------------------------------------------------------------------
  // Scattered-pilot comb and probe port
  // ---------------------------------------------------------------------------
  logic       comb_req;
  bin_t       comb_bin;
  logic       comb_decided;
  logic [1:0] comb_measured;

  cpd_acq_comb #(
      .LATENCY(probe.PROBE_LATENCY)
  ) u_comb (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (comb_start),
      .gi128       (timing.gi128),
      .window_start(cfg_bus.cfg.window_start),
      .kmin        (cfg_bus.cfg.kmin),
      .kmax        (cfg_bus.cfg.kmax),
      .probe_req   (comb_req),
      .probe_bin   (comb_bin),
      .rsp_valid   (probe.rsp_valid),
      .rsp_i       (probe.rsp_i),
      .rsp_q       (probe.rsp_q),
      .done        (comb_done),
      .decided     (comb_decided),
      .comb        (comb_measured)
  );

  assign comb_start = (state == ST_VOTE) && (vote_done || !pass_probed) && !preamble;

  // ---------------------------------------------------------------------------
  // Integer offset search
  // ---------------------------------------------------------------------------
  logic              search_req;
  bin_t              search_bin;
  // The decision of each symbol is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              search_decided;
  logic signed [6:0] search_hypothesis;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              int_valid;
  logic signed [7:0] int_cfo;

  assign search_on = !cfg_bus.cfg.manual && !int_valid && !pass_stale;
  assign search_start = search_on
      && (((state == ST_VOTE) && (vote_done || !pass_probed) && preamble)
          || ((state == ST_COMB) && comb_done));

  cpd_acq_int #(
      .LATENCY(probe.PROBE_LATENCY)
  ) u_int (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (cfg_bus.restart),
      .list_start(list_start),
      .entry_take(list_take && !cplist.empty),
      .entry_span(cplist.span),
      .start     (search_start),
      .seq       (timing.seq),
      .threshold (cfg_bus.cfg.preamble_threshold),
      .probe_req (search_req),
      .probe_bin (search_bin),
      .rsp_i     (probe.rsp_i),
      .rsp_q     (probe.rsp_q),
      .done      (search_done),
      .decided   (search_decided),
      .hypothesis(search_hypothesis),
      .int_valid (int_valid),
      .int_cfo   (int_cfo)
  );

  // The passes never overlap, so the port is shared by a plain mux
  assign probe.req = entry_valid || comb_req || search_req;
  always_comb begin
    if (entry_valid) begin
      probe.bin = cp_bin;
    end else if (comb_req) begin
      probe.bin = comb_bin;
    end else begin
      probe.bin = search_bin;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol decision
  // ---------------------------------------------------------------------------

  logic  lidx_known;
  lidx_t lidx_next;
  lidx_t lidx_counted;
  lidx_t lidx_counted_q;
  lidx_t lidx;
  logic  seq_known;
  seq_t  seq_last;
  logic  seq_gap;
  logic  flush;

  // A symbol is a preamble when fewer than half of its pilots pass. With no
  // pilot in the window there is nothing to vote on, so it stays a data symbol.
  assign preamble = (cp_count != '0) && ({pass_count, 1'b0} < {1'b0, cp_count});

  // In automatic mode missing symbols are counted as data symbols
  always_comb begin
    if (preamble) begin
      lidx_counted = '0;
    end else if (lidx_known && !cfg_bus.cfg.manual) begin
      lidx_counted = lidx_next + LIDX_W'(timing.seq - seq_last - 1'b1);
    end else if (lidx_known) begin
      lidx_counted = lidx_next;
    end else if (cfg_bus.cfg.manual) begin
      lidx_counted = LIDX_W'(cfg_bus.cfg.man_lmod);
    end else begin
      lidx_counted = '0;
    end
  end

  assign seq_gap = !seq_known || (timing.seq != seq_last + 1'b1);

  // Registered off the decision path. Its inputs settle at the vote, at least
  // CPE_WAIT clocks before the decision.
  always_ff @(posedge clk) begin
    lidx_counted_q <= lidx_counted;
  end

  // ---------------------------------------------------------------------------
  // Symbol ratio
  // ---------------------------------------------------------------------------
  logic ratio_known;
  seq_t ratio_seq;
  logic ratio_low;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_bus.restart) begin
      ratio_known <= 1'b0;
      ratio_seq   <= '0;
      ratio_low   <= 1'b0;
    end else if (lock.ratio_valid) begin
      ratio_known <= 1'b1;
      ratio_seq   <= lock.ratio_seq;
      ratio_low   <= lock.ratio < cfg_bus.cfg.guard_threshold;
    end
  end

  // ---------------------------------------------------------------------------
  // Drop rule
  // ---------------------------------------------------------------------------
  logic judged_once;
  logic drained_once;
  seq_t release_distance;
  seq_t drain_distance;
  logic judged;
  logic held;
  logic low;
  logic early;
  logic drop;
  logic drop_remeasure;
  logic dropped_last;

  assign release_distance = timing.seq - cfg_bus.release_from;
  assign drain_distance = timing.seq - cfg_bus.drain_from;

  // Symbols from F are judged, symbols from R are drained unless their own
  // ratio is low. Manual mode judges every symbol and drains all but those
  // framed while the AGC gears run.
  assign judged = cfg_bus.cfg.manual
                || (!pass_stale && (judged_once
                                    || (cfg_bus.release_open && !release_distance[SEQ_W-1])));
  assign held = !cfg_bus.cfg.manual
              && !(drained_once || (cfg_bus.drain_open && !drain_distance[SEQ_W-1]));
  assign low = !cfg_bus.cfg.manual && ratio_known && (ratio_seq == timing.seq) && ratio_low;
  assign drop = !judged || held || low || early;
  assign drop_remeasure = !judged || (!held && low);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_bus.restart) begin
      judged_once  <= 1'b0;
      drained_once <= 1'b0;
      dropped_last <= 1'b0;
    end else if (decide && !pass_stale) begin
      judged_once  <= judged_once || (!cfg_bus.cfg.manual && judged);
      drained_once <= drained_once || (!cfg_bus.cfg.manual && judged && !held);
      dropped_last <= drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Manual symbols framed while the AGC gears run
  // ---------------------------------------------------------------------------
  localparam int unsigned START_W = TIMING_W + 1;

  typedef logic [START_W-1:0] start_t;

  start_t second_start;
  logic   first_early;
  logic   second_early;
  logic   early_open;

  // Only symbols 0 and 1 can start before the gears end. The compares use
  // static fields, so they are registered away from the drop path.
  assign second_start = start_t'(cfg_bus.cfg.man_timing)
                      + start_t'(FFT_N + (cfg_bus.cfg.gi128 ? NG_1_128 : NG_1_64));

  always_ff @(posedge clk) begin
    first_early  <= start_t'(cfg_bus.cfg.man_timing) < start_t'(AGC_GEAR_END);
    second_early <= second_start < start_t'(AGC_GEAR_END);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_open <= 1'b1;
    end else if (decide && !pass_stale && (timing.seq[SEQ_W-1:1] != '0)) begin
      early_open <= 1'b0;
    end
  end

  assign early = cfg_bus.cfg.manual && cfg_bus.fe_status.agc_geared && early_open
               && (((timing.seq == SEQ_W'(0)) && first_early)
                   || ((timing.seq == SEQ_W'(1)) && second_early));

  // ---------------------------------------------------------------------------
  // Comb check
  // ---------------------------------------------------------------------------

  // A mismatch is confirmed when the next symbol, with no gap in the
  // sequence, repeats it with the same offset. In automatic mode l then moves
  // by that offset. Manual mode holds l to MAN_LMOD and its count.
  logic       mismatch;
  logic [1:0] comb_offset;
  logic       pending;
  logic [1:0] pending_offset;
  logic       confirmed;
  logic       correct;
  logic       remeasure_q;
  logic       remeasure;
  logic       remeasured;

  // After a preamble, a drop or a gap the first decided comb sets l mod 4 at
  // once. A preamble counts because a data symbol voted a preamble restarts l.
  assign remeasure = !cfg_bus.cfg.manual && (remeasure_q || seq_gap);
  assign remeasured = remeasure && !preamble && comb_decided;

  assign comb_offset = comb_measured - lidx_counted_q[1:0];
  assign mismatch = !preamble && comb_decided && (comb_offset != '0);
  assign confirmed = mismatch && pending && (pending_offset == comb_offset) && !seq_gap;
  assign correct = !cfg_bus.cfg.manual && (confirmed || (remeasured && mismatch));
  assign lidx = correct ? lidx_counted_q + LIDX_W'(comb_offset) : lidx_counted_q;
  assign flush = seq_gap || correct || (!cfg_bus.cfg.manual && dropped_last);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_bus.restart) begin
      pending        <= 1'b0;
      pending_offset <= '0;
      remeasure_q    <= 1'b1;
    end else if (decide && !pass_stale) begin
      pending        <= mismatch && !confirmed && !remeasured;
      pending_offset <= comb_offset;
      remeasure_q    <= drop_remeasure || preamble || (remeasure && !remeasured);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_bus.restart) begin
      lidx_known <= 1'b0;
      lidx_next  <= '0;
      seq_known  <= 1'b0;
      seq_last   <= '0;
    end else if (decide && !pass_stale) begin
      lidx_known <= 1'b1;
      lidx_next  <= preamble ? '0 : lidx + 1'b1;
      seq_known  <= 1'b1;
      seq_last   <= timing.seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Window offset of the timeline
  // ---------------------------------------------------------------------------

  // Every automatic slip follows the signal, so the estimator may only take out
  // the slips since the timeline started.
  woff_t timeline_woff_q;
  woff_t timeline_woff;
  woff_t release_woff;

  assign timeline_woff = flush ? timing.woff : timeline_woff_q;
  assign release_woff = timing.woff - timeline_woff;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_bus.restart) begin
      timeline_woff_q <= '0;
    end else if (decide && !pass_stale) begin
      timeline_woff_q <= timeline_woff;
    end
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_bus.valid <= 1'b0;
    end else if (decide) begin
      release_bus.valid <= 1'b1;
    end else if (release_taken) begin
      release_bus.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      release_bus.drop           <= drop;
      release_bus.stale          <= pass_stale;
      release_bus.desc.seq       <= timing.seq;
      release_bus.desc.lidx      <= lidx;
      release_bus.desc.preamble  <= preamble;
      release_bus.desc.rc_enable <= cfg_bus.cfg.rc_enable;
      release_bus.desc.gi128     <= timing.gi128;
      release_bus.desc.cpe       <= loop.cpe_valid ? loop.cpe : '0;
      release_bus.desc.woff      <= release_woff;
      release_bus.desc.exponent  <= exponent;
      release_bus.desc.flush     <= flush;
    end
  end

  // Last symbol sent to the drain, kept through restarts for the estimator
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_bus.released_seq <= '0;
      cfg_bus.released_any <= 1'b0;
    end else if (release_taken && !release_bus.drop) begin
      cfg_bus.released_seq <= release_bus.desc.seq;
      cfg_bus.released_any <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lock report
  // ---------------------------------------------------------------------------
  logic report_judged;
  logic report_cpe_valid;
  logic report_decided;
  logic report_agree;

  always_ff @(posedge clk) begin
    if (decide) begin
      report_judged    <= judged;
      report_cpe_valid <= loop.cpe_valid;
      report_decided   <= !preamble && comb_decided;
      report_agree     <= !preamble && comb_decided && (comb_measured == lidx[1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_bus.restart) begin
      lock.sym_valid <= 1'b0;
    end else begin
      lock.sym_valid <= release_taken && report_judged;
    end
  end

  always_ff @(posedge clk) begin
    if (release_taken) begin
      lock.sym_seq          <= release_bus.desc.seq;
      lock.sym_preamble     <= release_bus.desc.preamble;
      lock.sym_gi128        <= release_bus.desc.gi128;
      lock.sym_cpe_valid    <= report_cpe_valid;
      lock.sym_cpe          <= release_bus.desc.cpe;
      lock.sym_comb_decided <= report_decided;
      lock.sym_comb_agree   <= report_agree;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || cfg_bus.restart) begin
      cfg_bus.acq_status <= '0;
      cfg_bus.acq_events <= '0;
    end else begin
      cfg_bus.acq_events              <= '0;
      cfg_bus.acq_events[EV_PREAMBLE] <= decide && preamble && !drop;
      cfg_bus.acq_status.int_valid    <= int_valid;
      cfg_bus.acq_status.int_cfo      <= int_cfo;
      if (release_taken && !release_bus.drop) begin
        cfg_bus.acq_status.lmod          <= release_bus.desc.lidx[1:0];
        cfg_bus.acq_status.lidx          <= release_bus.desc.lidx;
        cfg_bus.acq_status.preamble_last <= release_bus.desc.preamble;
      end
    end
  end

endmodule
