// =============================================================================
// cpd_seq.sv : acquisition sequencer
// =============================================================================

module cpd_seq
  import cpd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   run_next,
    input  logic                   manual,
    input  logic                   gi128,
    input  logic                   elem_valid,
    input  logic                   boundary,
    input  logic                   agc_settled,
    input  logic                   int_valid,
    input  logic                   timing_lock,
    input  logic                   freq_lock,
    input  logic                   frame_lock,
    input  logic                   loops_settled,
    input  logic       [      7:0] timeout_agc,
    input  logic       [      7:0] timeout_timing,
    input  logic       [      7:0] timeout_cfo,
    input  logic       [      7:0] timeout_frame,
    input  logic       [      7:0] timeout_pullin,
    input  logic       [      7:0] timeout_fill,
    input  logic       [      3:0] release_hold,
    output seq_state_e             seq_state,
    output logic                   loops_open,
    output logic                   restart,
    output logic       [     31:0] restart_index,
    output logic                   run_framed,
    output logic                   release_open,
    output seq_t                   release_from,
    output logic                   drain_open,
    output seq_t                   drain_from,
    output logic       [IRQ_W-1:0] seq_events
);

  localparam int unsigned DWELL_W = 8;
  localparam int unsigned POS_W = TIMING_W;
  localparam int unsigned PULLIN_MIN = 2;
  localparam int unsigned FILL_MIN = 4;

  typedef logic [DWELL_W-1:0] dwell_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  seq_state_e             state_q;
  seq_state_e             state_d;
  dwell_t                 dwell_q;
  dwell_t                 dwell_d;
  logic       [POS_W-1:0] period_pos_q;
  logic       [POS_W-1:0] period_last;
  logic                   period_started_q;
  logic                   elem_q;
  logic                   tick;
  seq_t                   boundary_count_q;
  logic       [     31:0] elem_index_q;
  logic                   release_open_d;
  seq_t                   release_from_d;
  logic                   drain_open_d;
  seq_t                   drain_from_d;
  logic                   restart_d;
  logic                   timeout_d;
  logic                   lock_d;
  logic                   lock_lost_d;
  logic                   all_locked;

  // Decision at a boundary
  seq_state_e             edge_state;
  logic                   edge_advance;
  logic                   edge_timeout;
  logic                   edge_lost;
  logic       [DWELL_W:0] dwell_since;
  logic       [      7:0] state_timeout;

  // ---------------------------------------------------------------------------
  // Action points
  // ---------------------------------------------------------------------------

  // The boundary pulse comes one clock after the strobe of its sample, so the
  // period count runs on the delayed strobe and both meet in one clock.
  assign period_last = gi128 ? POS_W'(FFT_N + NG_1_128 - 1) : POS_W'(FFT_N + NG_1_64 - 1);
  assign tick = elem_q && period_started_q && (period_pos_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || !run_next || restart_d) begin
      elem_q           <= 1'b0;
      period_pos_q     <= '0;
      period_started_q <= 1'b0;
      elem_index_q     <= '0;
    end else begin
      elem_q <= elem_valid;
      if (elem_q) begin
        elem_index_q     <= elem_index_q + 1'b1;
        period_started_q <= 1'b1;
        period_pos_q     <= (period_pos_q == period_last) ? '0 : period_pos_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision at a boundary
  // ---------------------------------------------------------------------------
  assign all_locked  = timing_lock && freq_lock && frame_lock;
  assign dwell_since = {1'b0, dwell_q} + 1'b1;

  always_comb begin
    unique case (state_q)
      SEQ_CFO:    state_timeout = timeout_cfo;
      SEQ_FRAME:  state_timeout = timeout_frame;
      SEQ_PULLIN: state_timeout = timeout_pullin;
      SEQ_FILL:   state_timeout = timeout_fill;
      default:    state_timeout = '0;
    endcase
  end

  always_comb begin
    edge_state   = state_q;
    edge_advance = 1'b0;
    edge_lost    = 1'b0;
    unique case (state_q)
      SEQ_TIMING: begin
        edge_advance = 1'b1;
        edge_state   = SEQ_CFO;
      end
      SEQ_CFO: begin
        edge_advance = int_valid;
        edge_state   = SEQ_FRAME;
      end
      SEQ_FRAME: begin
        edge_advance = frame_lock;
        edge_state   = SEQ_PULLIN;
      end
      SEQ_PULLIN: begin
        edge_advance = (dwell_since >= (DWELL_W + 1)'(PULLIN_MIN)) && timing_lock
                     && loops_settled;
        edge_state   = SEQ_FILL;
      end
      SEQ_FILL: begin
        edge_advance = (dwell_since >= (DWELL_W + 1)'(FILL_MIN)) && all_locked;
        edge_state   = SEQ_LOCKED;
        edge_lost    = !(timing_lock && frame_lock);
      end
      SEQ_LOCKED: begin
        edge_lost = !manual && !all_locked;
      end
      default: begin
      end
    endcase

    edge_timeout = !edge_advance && !edge_lost && (state_timeout != '0)
                 && (dwell_since == (DWELL_W + 1)'(state_timeout));
    if (!edge_advance) begin
      edge_state = state_q;
    end
    if (edge_timeout || edge_lost) begin
      edge_state = SEQ_AGC;
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d        = state_q;
    dwell_d        = dwell_q;
    release_open_d = release_open;
    release_from_d = release_from;
    drain_open_d   = drain_open;
    drain_from_d   = drain_from;
    restart_d      = 1'b0;
    timeout_d      = 1'b0;
    lock_d         = 1'b0;
    lock_lost_d    = 1'b0;

    if (!run_next) begin
      state_d        = SEQ_IDLE;
      dwell_d        = '0;
      release_open_d = 1'b0;
      release_from_d = '0;
      drain_open_d   = 1'b0;
      drain_from_d   = '0;
    end else if (state_q == SEQ_IDLE) begin
      state_d = manual ? SEQ_LOCKED : SEQ_AGC;
    end else if (!manual) begin
      if (state_q == SEQ_AGC) begin
        if (tick) begin
          if (agc_settled) begin
            state_d = SEQ_TIMING;
            dwell_d = '0;
          end else if ((timeout_agc != '0) && (dwell_since == (DWELL_W + 1)'(timeout_agc))) begin
            timeout_d = 1'b1;
          end else begin
            dwell_d = (dwell_q == '1) ? dwell_q : dwell_q + 1'b1;
          end
        end
      end else if (boundary) begin
        state_d     = edge_state;
        timeout_d   = edge_timeout;
        lock_lost_d = edge_lost;
        lock_d      = edge_advance && (edge_state == SEQ_LOCKED);
        if (edge_advance) begin
          dwell_d = '0;
        end else begin
          dwell_d = (dwell_q == '1) ? dwell_q : dwell_q + 1'b1;
        end
        if (edge_advance && (edge_state == SEQ_FRAME)) begin
          release_open_d = 1'b1;
          release_from_d = boundary_count_q;
        end
        if (edge_advance && (edge_state == SEQ_FILL)) begin
          drain_open_d = 1'b1;
          drain_from_d = boundary_count_q + SEQ_W'(release_hold);
        end
      end else if (tick && (state_q == SEQ_TIMING)) begin
        if ((timeout_timing != '0) && (dwell_since == (DWELL_W + 1)'(timeout_timing))) begin
          timeout_d = 1'b1;
        end else begin
          dwell_d = (dwell_q == '1) ? dwell_q : dwell_q + 1'b1;
        end
      end

      restart_d = timeout_d || lock_lost_d;
      if (restart_d) begin
        state_d        = SEQ_AGC;
        dwell_d        = '0;
        release_open_d = 1'b0;
        drain_open_d   = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= SEQ_IDLE;
      dwell_q       <= '0;
      release_open  <= 1'b0;
      release_from  <= '0;
      drain_open    <= 1'b0;
      drain_from    <= '0;
      restart       <= 1'b0;
      restart_index <= '0;
      seq_events    <= '0;
    end else begin
      state_q      <= state_d;
      dwell_q      <= dwell_d;
      release_open <= release_open_d;
      release_from <= release_from_d;
      drain_open   <= drain_open_d;
      drain_from   <= drain_from_d;
      restart      <= restart_d;
      if (restart_d) begin
        restart_index <= elem_index_q;
      end
      seq_events               <= '0;
      seq_events[EV_TIMEOUT]   <= timeout_d;
      seq_events[EV_LOCK]      <= lock_d;
      seq_events[EV_LOCK_LOST] <= lock_lost_d;
    end
  end

  // The framer numbers symbols from 0 after each reset or restart
  always_ff @(posedge clk) begin
    if (!rst_n || !run_next || restart_d) begin
      boundary_count_q <= '0;
      run_framed       <= 1'b0;
    end else if (boundary) begin
      boundary_count_q <= boundary_count_q + 1'b1;
      run_framed       <= 1'b1;
    end
  end

  assign seq_state = state_q;

  // ---------------------------------------------------------------------------
  // Loop control
  // ---------------------------------------------------------------------------

  // Manual mode holds every loop open at its register value. In automatic mode
  // the loops close at the first boundary after FRAME is entered, which is the
  // first one that leaves the FRAME dwell count above zero. Symbol F - 1 is
  // framed before the integer offset applies, so its decision must find the
  // loops still open.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loops_open <= 1'b1;
    end else begin
      loops_open <= manual || !((state_d inside {SEQ_PULLIN, SEQ_FILL, SEQ_LOCKED})
                                || ((state_d == SEQ_FRAME) && (dwell_d != '0)));
    end
  end

endmodule
