// =============================================================================
// cpd_ts_framer.sv : FFT window framing and symbol boundary
// =============================================================================

module cpd_ts_framer
  import cpd_pkg::*;
#(
    localparam int unsigned POS_W = 13
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        restart,
    // elementary samples
    input  logic                        sample_valid,
    input  elem_sample_t                sample_i,
    input  elem_sample_t                sample_q,
    // manual timing
    input  logic                        manual,
    input  logic                        man_gi128,
    input  logic         [TIMING_W-1:0] man_timing,
    // acquired guard and timing
    input  logic                        found_event,
    input  logic                        found_gi128,
    input  logic         [   POS_W-1:0] found_first,
    input  phase_t                      found_frac,
    // window slips
    input  logic                        slip_valid,
    input  logic                        slip_late,
    input  logic         [SLIP_CNT_W-1:0] slip_count,
    // FFT write
    output logic                        fftw_valid,
    output elem_sample_t                fftw_i,
    output elem_sample_t                fftw_q,
    output bin_t                        fftw_index,
    output logic                        fftw_start,
    output timing_desc_t                fftw_desc,
    // boundary reports
    output logic                        boundary,
    output logic                        period_mark,
    output logic                        bnd_framed,
    output seq_t                        bnd_seq,
    output elem_index_t                 bnd_index,
    output elem_index_t                 bnd_next,
    output woff_t                       bnd_woff,
    output logic                        bnd_gi128,
    output phase_t                      bnd_frac,
    // last useful sample of the latest framed symbol
    output logic                        last_pending,
    output logic                        last_gi128,
    output logic         [   POS_W-1:0] last_position,
    output seq_t                        last_seq,
    input  logic                        last_taken
);

  // ---------------------------------------------------------------------------
  // Symbol geometry
  // ---------------------------------------------------------------------------
  localparam logic [POS_W-1:0] NS_64 = POS_W'(FFT_N + NG_1_64);
  localparam logic [POS_W-1:0] NS_128 = POS_W'(FFT_N + NG_1_128);
  localparam logic [POS_W-1:0] GUARD_64 = POS_W'(NG_1_64);
  localparam logic [POS_W-1:0] GUARD_128 = POS_W'(NG_1_128);
  localparam logic [POS_W-1:0] USEFUL_LEN = POS_W'(FFT_N);
  localparam logic [POS_W-1:0] BACKOFF_64 = POS_W'(NG_1_64 / 16);
  localparam logic [POS_W-1:0] BACKOFF_128 = POS_W'(NG_1_128 / 16);
  localparam logic [POS_W-1:0] EARLIEST_64 = POS_W'(NG_1_64 / 2);
  localparam logic [POS_W-1:0] EARLIEST_128 = POS_W'(NG_1_128 / 2);
  localparam int unsigned HOLD_N = NG_1_64 / 16;
  localparam int unsigned HOLD_W = $clog2(HOLD_N);

  // Everything but the sequence number restarts with the chain
  logic run_rst_n;

  assign run_rst_n = rst_n && !restart;

  // ---------------------------------------------------------------------------
  // Sample counters
  // ---------------------------------------------------------------------------

  // Phase of the sample count modulo each symbol length, used to start
  // framing on a detected timing.
  logic [POS_W-1:0] phase_64;
  logic [POS_W-1:0] phase_128;
  logic [TIMING_W-1:0] lead_count;

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      phase_64   <= '0;
      phase_128  <= '0;
      lead_count <= '0;
    end else if (sample_valid) begin
      phase_64   <= (phase_64 == NS_64 - 1'b1) ? '0 : phase_64 + 1'b1;
      phase_128  <= (phase_128 == NS_128 - 1'b1) ? '0 : phase_128 + 1'b1;
      lead_count <= (lead_count == '1) ? lead_count : lead_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Start point
  // ---------------------------------------------------------------------------
  logic [POS_W-1:0] man_guard;
  logic [POS_W-1:0] man_first;
  logic             man_early;
  logic [POS_W-1:0] found_guard;
  logic             start_manual;
  logic             start_found;

  assign man_guard = man_gi128 ? GUARD_128 : GUARD_64;
  assign man_first = POS_W'(man_timing);
  assign man_early = (man_first < man_guard);

  // A symbol 0 whose guard would begin before sample 0 is framed from sample 0
  // at the matching position, and its boundary is skipped.
  assign start_manual = manual
      && (man_early ? (lead_count == '0) : (lead_count == TIMING_W'(man_first - man_guard)));

  // Automatic start
  logic             armed;
  logic             armed_gi128;
  logic [POS_W-1:0] armed_phase;
  logic [POS_W-1:0] armed_target;
  logic             armed_eligible;
  logic [POS_W-1:0] armed_earliest;
  logic [POS_W-1:0] found_backoff;
  logic [POS_W-1:0] found_lead;
  logic [POS_W-1:0] found_target;
  logic             at_earliest;

  assign found_guard = armed_gi128 ? GUARD_128 : GUARD_64;
  assign found_backoff = found_gi128 ? BACKOFF_128 : BACKOFF_64;
  assign found_lead = (found_gi128 ? GUARD_128 : GUARD_64) + found_backoff;
  assign found_target = (found_first >= found_lead) ? (found_first - found_lead)
                                                    : (found_first + USEFUL_LEN - found_backoff);

  assign armed_phase = armed_gi128 ? phase_128 : phase_64;
  assign armed_earliest = armed_gi128 ? EARLIEST_128 : EARLIEST_64;
  assign at_earliest = (armed_phase == armed_earliest);
  assign start_found = !manual && armed && (armed_eligible || at_earliest)
      && (armed_phase == armed_target);

  // ---------------------------------------------------------------------------
  // Symbol position
  // ---------------------------------------------------------------------------

  // The position runs over the symbol from the first guard sample (0) to the
  // last useful sample (Ns - 1).
  logic              running;
  logic              frame_gi128;
  logic  [POS_W-1:0] frame_backoff;
  logic  [POS_W-1:0] position;
  logic [SLIP_CNT_W-1:0] guard_hold;
  logic              slip_pending;
  logic              slip_pending_late;
  logic [SLIP_CNT_W-1:0] slip_pending_count;
  woff_t             woff;
  seq_t              seq;

  logic  [POS_W-1:0] frame_guard;
  logic  [POS_W-1:0] frame_last;
  logic              at_boundary;
  logic              apply_slip;

  assign frame_guard = frame_gi128 ? GUARD_128 : GUARD_64;
  assign frame_last  = frame_gi128 ? (NS_128 - 1'b1) : (NS_64 - 1'b1);
  assign at_boundary = running && (position == '0) && (guard_hold == '0);
  assign apply_slip  = at_boundary && slip_pending;

  // The acquiring window has ended when the event comes, so the first sample
  // at the earliest phase after it lies in the next window.
  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      armed          <= 1'b0;
      armed_gi128    <= 1'b0;
      armed_target   <= '0;
      armed_eligible <= 1'b0;
    end else if (found_event && !running) begin
      armed          <= 1'b1;
      armed_gi128    <= found_gi128;
      armed_target   <= found_target;
      armed_eligible <= 1'b0;
    end else if (sample_valid && armed && at_earliest) begin
      armed_eligible <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      running       <= 1'b0;
      frame_gi128   <= 1'b0;
      frame_backoff <= '0;
      position      <= '0;
      guard_hold    <= '0;
    end else if (sample_valid) begin
      if (!running) begin
        if (start_manual) begin
          running       <= 1'b1;
          frame_gi128   <= man_gi128;
          frame_backoff <= '0;
          position      <= man_early ? (man_guard - man_first + 1'b1) : POS_W'(1);
        end else if (start_found) begin
          running       <= 1'b1;
          frame_gi128   <= armed_gi128;
          frame_backoff <= armed_gi128 ? BACKOFF_128 : BACKOFF_64;
          position      <= POS_W'(1);
        end
      end else if (apply_slip && slip_pending_late) begin
        position   <= '0;
        guard_hold <= slip_pending_count;
      end else if (apply_slip) begin
        position <= POS_W'(slip_pending_count) + 1'b1;
      end else if (guard_hold > SLIP_CNT_W'(1)) begin
        guard_hold <= guard_hold - 1'b1;
      end else if (position == frame_last) begin
        position <= '0;
      end else begin
        position   <= position + 1'b1;
        guard_hold <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window slips
  // ---------------------------------------------------------------------------

  // A request waits for the next boundary. A request in the same clock as the
  // boundary that applies the previous one is kept for the boundary after.
  logic sample_at_boundary;

  assign sample_at_boundary = sample_valid && apply_slip;

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      slip_pending       <= 1'b0;
      slip_pending_late  <= 1'b0;
      slip_pending_count <= SLIP_CNT_W'(1);
      woff               <= '0;
    end else begin
      if (slip_valid) begin
        slip_pending       <= 1'b1;
        slip_pending_late  <= slip_late;
        slip_pending_count <= (slip_count == '0) ? SLIP_CNT_W'(1) : slip_count;
      end else if (sample_at_boundary) begin
        slip_pending <= 1'b0;
      end

      if (sample_at_boundary) begin
        woff <= slip_pending_late ? woff + woff_t'(slip_pending_count)
                                  : woff - woff_t'(slip_pending_count);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic             mark;

  // Framing begins on the start sample itself, so its position and guard are
  // the ones loaded at the start rather than the running registers.
  logic             emit;
  logic             emit_first;
  logic             emit_boundary;
  logic [POS_W-1:0] emit_position;
  logic [POS_W-1:0] emit_guard;
  logic             emit_gi128;
  logic [POS_W-1:0] emit_offset;
  logic [POS_W-1:0] emit_index;
  logic             emit_useful;
  logic             capture;

  always_comb begin
    emit_position = position;
    emit_guard    = frame_guard;
    emit_gi128    = frame_gi128;
    emit_boundary = 1'b0;
    if (!running && start_manual) begin
      emit_position = man_early ? (man_guard - man_first) : '0;
      emit_guard    = man_guard;
      emit_gi128    = man_gi128;
      emit_boundary = !man_early;
    end else if (!running && start_found) begin
      emit_position = '0;
      emit_guard    = found_guard;
      emit_gi128    = armed_gi128;
      emit_boundary = 1'b1;
    end else if (running) begin
      emit_boundary = at_boundary;
    end
  end

  // With a back-off the first useful samples in time are held and written
  // last, which rotates the window back onto the detected timing.
  assign emit_useful = sample_valid && (running || start_manual || start_found)
      && (emit_position >= emit_guard);
  assign emit_offset = emit_position - emit_guard;
  assign emit_index = emit_offset - frame_backoff;
  assign emit = emit_useful && (emit_offset >= frame_backoff);
  assign capture = emit_useful && running && (emit_offset < frame_backoff);
  assign emit_first = emit && (emit_index == '0);

  // Held samples
  elem_sample_t             hold_i     [HOLD_N];
  elem_sample_t             hold_q     [HOLD_N];
  logic         [POS_W-1:0] tail_count;
  bin_t                     tail_index;
  logic                     tail;

  assign tail = (tail_count != '0);

  always_ff @(posedge clk) begin
    if (capture) begin
      hold_i[emit_index[HOLD_W-1:0]] <= sample_i;
      hold_q[emit_index[HOLD_W-1:0]] <= sample_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      tail_count <= '0;
      tail_index <= '0;
    end else if (emit && (emit_offset == USEFUL_LEN - 1'b1)) begin
      tail_count <= frame_backoff;
      tail_index <= '0 - BIN_W'(frame_backoff);
    end else if (tail) begin
      tail_count <= tail_count - 1'b1;
      tail_index <= tail_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      fftw_valid <= 1'b0;
      fftw_start <= 1'b0;
      boundary <= 1'b0;
      period_mark <= 1'b0;
    end else begin
      fftw_valid <= emit || tail;
      fftw_start <= emit_first;
      boundary <= sample_valid && emit_boundary;
      period_mark <= sample_valid && mark;
    end
  end

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      seq <= '0;
    end else if (emit_first) begin
      seq <= seq + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary reports
  // ---------------------------------------------------------------------------

  // In automatic mode the first sample of every period after the first is
  // marked, with the period of the configured guard, unless it is a boundary.
  elem_index_t             elem_count;
  logic        [POS_W-1:0] period_phase;
  seq_t                    period_count;
  phase_t                  start_frac;
  logic        [POS_W-1:0] period;
  logic                    tick;
  logic        [POS_W-1:0] report_length;
  logic                    report_late;
  logic                    report_early;

  assign period = man_gi128 ? NS_128 : NS_64;
  assign tick = (period_phase == '0) && (elem_count != '0);
  assign mark = !manual && tick && !emit_boundary;
  assign report_late = apply_slip && slip_pending_late;
  assign report_early = apply_slip && !slip_pending_late;
  assign report_length = emit_guard + USEFUL_LEN;

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      elem_count   <= '0;
      period_phase <= '0;
      period_count <= 16'd1;
      start_frac   <= '0;
    end else if (sample_valid) begin
      elem_count   <= elem_count + 1'b1;
      period_phase <= (period_phase == period - 1'b1) ? '0 : period_phase + 1'b1;
      if (tick) begin
        period_count <= period_count + 1'b1;
      end
      if (!running && start_found) begin
        start_frac <= found_frac;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid && emit_boundary) begin
      bnd_framed <= 1'b1;
      bnd_seq <= seq;
      bnd_index <= elem_count;
      bnd_next   <= elem_count + elem_index_t'(report_length)
                  + (report_late ? elem_index_t'(slip_pending_count) : '0)
                  - (report_early ? elem_index_t'(slip_pending_count) : '0);
      bnd_woff   <= report_late ? woff + woff_t'(slip_pending_count)
                  : report_early ? woff - woff_t'(slip_pending_count) : woff;
      bnd_gi128 <= emit_gi128;
      bnd_frac <= (!running && start_found) ? found_frac : start_frac;
    end else if (sample_valid && mark) begin
      bnd_framed <= 1'b0;
      bnd_seq    <= period_count;
      bnd_index  <= elem_count;
      bnd_next   <= elem_count + elem_index_t'(period);
      bnd_woff   <= '0;
      bnd_gi128  <= 1'b0;
      bnd_frac   <= '0;
    end
  end

  // The peak search is centred on the last useful sample of the detected
  // timing, which comes a back-off after the last sample in the window. It is
  // armed on the strobe of its first sample at the latest, and the metric of
  // that sample leaves the correlator many clocks later.
  logic             emit_last;
  logic [POS_W-1:0] last_phase;
  logic [POS_W-1:0] last_ahead;
  logic [POS_W-1:0] last_length;

  assign emit_last   = emit && (emit_offset == USEFUL_LEN - 1'b1 - POS_W'(TS_PEAK_SEARCH));
  assign last_phase  = emit_gi128 ? phase_128 : phase_64;
  assign last_length = emit_gi128 ? NS_128 : NS_64;
  assign last_ahead  = last_phase + frame_backoff + POS_W'(TS_PEAK_SEARCH);

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      last_pending <= 1'b0;
    end else if (emit_last) begin
      last_pending <= 1'b1;
    end else if (last_taken) begin
      last_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_last) begin
      last_gi128    <= emit_gi128;
      last_position <= (last_ahead >= last_length) ? (last_ahead - last_length) : last_ahead;
      last_seq      <= seq - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      fftw_i     <= sample_i;
      fftw_q     <= sample_q;
      fftw_index <= BIN_W'(emit_index);
    end else if (tail) begin
      fftw_i     <= hold_i[tail_index[HOLD_W-1:0]];
      fftw_q     <= hold_q[tail_index[HOLD_W-1:0]];
      fftw_index <= tail_index;
    end
    if (emit_first) begin
      fftw_desc.seq   <= seq;
      fftw_desc.woff  <= woff;
      fftw_desc.gi128 <= emit_gi128;
    end
  end

endmodule
