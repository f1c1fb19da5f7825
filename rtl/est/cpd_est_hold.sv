// =============================================================================
// cpd_est_hold.sv : two-dimensional symbol timeline of the estimator
// =============================================================================

module cpd_est_hold
  import cpd_pkg::*;
  import cpd_est_pkg::*;
  import cpd_est_hold_pkg::*;
#(
    parameter int unsigned IDLE_W = HOLD_IDLE_W
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  est_2d,
    input  logic                                  manual,
    input  carrier_t                              window_start,
    input  carrier_t                              kmin,
    input  carrier_t                              kmax,
    input  notch_cfg_t       [     NUM_NOTCH-1:0] notch,
    input  logic                                  restart,
    input  seq_t                                  released_seq,
    input  logic                                  released_any,
           cpd_cell_if.snk                        cells,
           cpd_class_if.est                       arrive,
           cpd_class_if.est                       emit,
           cpd_est2d_if.hold                      out,
    output logic                                  flush_event,
    output logic             [HOLD_FLUSHED_W-1:0] flushed,
    output logic                                  two_d_last
);

  localparam int unsigned REDUCE_MOD = DX_1_128 * DY;
  localparam int unsigned REDUCE_W = 8;
  localparam int unsigned BIT_COUNT_W = 5;
  localparam int unsigned FIFO_COUNT_W = $clog2(HOLD_FIFO_DEPTH + 1);

  typedef enum logic [3:0] {
    ST_IDLE       = 4'd0,
    ST_PASS_REQ   = 4'd1,
    ST_PASS       = 4'd2,
    ST_START      = 4'd3,
    ST_ARRIVE_REQ = 4'd4,
    ST_ARRIVE     = 4'd5,
    ST_FLUSH_WAIT = 4'd6,
    ST_FLUSH_RUN  = 4'd7
  } state_e;

  // A closed slot keeps the settings of its own timeline until it leaves
  typedef struct packed {
    sym_desc_t             desc;
    logic [HOLD_POS_W-1:0] pos;
    logic                  closed;
    logic                  two_d;
    logic [1:0]            ahead;
    logic                  bank;
  } slot_t;

  function automatic logic [HOLD_ADDR_W-1:0] slot_base(input logic [HOLD_SLOT_W-1:0] slot);
    unique case (slot)
      2'd1:    slot_base = HOLD_ADDR_W'(HOLD_SLOT_WORDS);
      2'd2:    slot_base = HOLD_ADDR_W'(2 * HOLD_SLOT_WORDS);
      default: slot_base = '0;
    endcase
  endfunction

  function automatic logic [HOLD_SLOT_W-1:0] slot_next(input logic [HOLD_SLOT_W-1:0] slot);
    slot_next = (slot == HOLD_SLOT_W'(HOLD_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Place of a slot behind the head, 0 for the oldest
  function automatic logic [HOLD_SLOT_W-1:0] slot_age(input logic [HOLD_SLOT_W-1:0] slot,
                                                      input logic [HOLD_SLOT_W-1:0] first);
    if (slot >= first) begin
      slot_age = slot - first;
    end else begin
      slot_age = slot + HOLD_SLOT_W'(HOLD_SLOTS) - first;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // First span carrier modulo 96, once after reset
  // ---------------------------------------------------------------------------
  carrier_t                   first_carrier;
  logic     [BIT_COUNT_W-1:0] reduce_bit;
  logic     [   REDUCE_W-1:0] reduce_rem;
  logic     [   REDUCE_W-1:0] reduce_next;
  logic                       setup_done;

  assign first_carrier = window_start - CARRIER_W'(SPAN_MARGIN);
  assign reduce_next   = {reduce_rem[REDUCE_W-2:0], first_carrier[reduce_bit]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduce_bit <= BIT_COUNT_W'(CARRIER_W - 1);
      reduce_rem <= '0;
      setup_done <= 1'b0;
    end else if (!setup_done) begin
      reduce_rem <= (reduce_next >= REDUCE_W'(REDUCE_MOD)) ? reduce_next - REDUCE_W'(REDUCE_MOD) :
                    reduce_next;
      if (reduce_bit == '0) begin
        setup_done <= 1'b1;
      end else begin
        reduce_bit <= reduce_bit - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Timeline state
  // ---------------------------------------------------------------------------
  state_e state;
  slot_t slots[HOLD_SLOTS];
  logic [HOLD_SLOT_W-1:0] head;
  logic [HOLD_COUNT_W-1:0] held;
  logic [HOLD_POS_W-1:0] timeline;  // data symbols in the timeline, saturating at Dy
  logic [HOLD_COUNT_W-1:0] open_held;  // held symbols of the current timeline
  logic bank;  // history bank of the current timeline
  logic [1:0] previous_lmod;
  logic previous_gi128;
  logic [IDLE_W-1:0] idle_count;
  sym_desc_t in_desc;

  logic first_seen;
  logic breaks;
  logic idle_flush;
  logic restart_flush;
  logic restart_pending;
  seq_t restart_seq;
  seq_t arrived_seq;
  logic arrived_any;
  logic out_idle;
  logic pipe_busy;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic out_busy;
  logic emit_pending;
  logic [HOLD_SLOT_W-1:0] write_slot;
  logic fire;
  logic flush_fire;
  span_t flush_span;
  logic head_closed;
  logic emit_closed;

  assign first_seen = (state == ST_IDLE) && cells.valid && cells.first;
  assign breaks = cells.desc.flush || (!cells.desc.preamble && timeline != '0 &&
                  (cells.desc.lidx[1:0] != previous_lmod + 1'b1 ||
                   cells.desc.gi128 != previous_gi128));
  assign idle_flush = est_2d && (state == ST_IDLE) && !cells.valid && held != '0 && (&idle_count);
  assign restart_flush = restart_pending && (state == ST_IDLE) && arrived_any &&
                         arrived_seq == restart_seq;
  assign out_idle = !out_busy && !pipe_busy && fifo_count == '0;
  assign head_closed = slots[head].closed;
  assign emit_closed = held == HOLD_COUNT_W'(HOLD_SLOTS) && head_closed;
  // Free slot after the held ones, or the oldest when all three are held
  always_comb begin
    unique case (held)
      2'd1:    write_slot = slot_next(head);
      2'd2:    write_slot = slot_next(slot_next(head));
      default: write_slot = head;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Run settings of the pipeline
  // ---------------------------------------------------------------------------
  logic                        run_arrive;
  logic                        run_emit;
  logic                        run_two_d;
  logic                        run_join;
  logic                        run_arrive_bank;
  logic                        run_emit_bank;
  logic      [            1:0] run_arrive_lmod;
  logic      [            1:0] run_emit_lmod;
  logic      [ HOLD_POS_W-1:0] run_emit_pos;
  logic      [            1:0] run_ahead;
  logic      [      EXP_W-1:0] run_arrive_exp;
  logic      [      EXP_W-1:0] run_emit_exp;
  logic      [HOLD_ADDR_W-1:0] run_write_base;
  logic      [HOLD_ADDR_W-1:0] run_read_base;
  logic                        run_gi128;
  logic      [  HOLD_DX_W-1:0] run_first_phase;
  logic      [            1:0] run_first_comb;
  logic                        run_emit_gi128;
  logic      [  HOLD_DX_W-1:0] run_emit_first_phase;
  logic      [            1:0] run_emit_first_comb;
  phase_t                      run_cpe;
  woff_t                       run_woff;
  sym_desc_t                   out_desc;
  logic                        out_two_d;
  logic                        out_flushed;
  logic                        start_arrival;
  logic                        start_flush;
  logic                        start_pass;

  // Grid phase and comb of span 0, for the arriving and the oldest held symbol
  logic      [  HOLD_DX_W-1:0] arrive_phase;
  logic      [            1:0] arrive_comb;
  logic      [  HOLD_DX_W-1:0] first_phase_held;
  logic      [            1:0] first_comb_held;

  cpd_est_hold_comb u_comb_arrive (
      .rem  (reduce_rem),
      .gi128(in_desc.gi128),
      .phase(arrive_phase),
      .comb (arrive_comb)
  );

  cpd_est_hold_comb u_comb_held (
      .rem  (reduce_rem),
      .gi128(slots[head].desc.gi128),
      .phase(first_phase_held),
      .comb (first_comb_held)
  );

  assign start_arrival = (state == ST_START) && out_idle && !in_desc.preamble;
  assign start_pass    = (state == ST_START) && out_idle && in_desc.preamble;
  assign start_flush   = (state == ST_FLUSH_WAIT) && out_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_arrive           <= 1'b0;
      run_emit             <= 1'b0;
      run_two_d            <= 1'b0;
      run_join             <= 1'b0;
      run_arrive_bank      <= 1'b0;
      run_emit_bank        <= 1'b0;
      run_arrive_lmod      <= '0;
      run_emit_lmod        <= '0;
      run_emit_pos         <= '0;
      run_ahead            <= '0;
      run_arrive_exp       <= '0;
      run_emit_exp         <= '0;
      run_write_base       <= '0;
      run_read_base        <= '0;
      run_gi128            <= 1'b0;
      run_first_phase      <= '0;
      run_first_comb       <= '0;
      run_emit_gi128       <= 1'b0;
      run_emit_first_phase <= '0;
      run_emit_first_comb  <= '0;
      run_cpe              <= '0;
      run_woff             <= '0;
      out_desc             <= '0;
      out_two_d            <= 1'b0;
      out_flushed          <= 1'b0;
    end else if (start_arrival) begin
      run_arrive           <= 1'b1;
      run_emit             <= held == HOLD_COUNT_W'(HOLD_SLOTS);
      run_two_d            <= !head_closed || slots[head].two_d;
      run_join             <= !head_closed;
      run_arrive_bank      <= bank;
      run_emit_bank        <= head_closed ? slots[head].bank : bank;
      run_arrive_lmod      <= in_desc.lidx[1:0];
      run_emit_lmod        <= slots[head].desc.lidx[1:0];
      run_emit_pos         <= slots[head].pos;
      run_ahead            <= head_closed ? slots[head].ahead : 2'd3;
      run_arrive_exp       <= in_desc.exponent;
      run_emit_exp         <= slots[head].desc.exponent;
      run_write_base       <= slot_base(write_slot);
      run_read_base        <= slot_base(head);
      run_gi128            <= in_desc.gi128;
      run_first_phase      <= arrive_phase;
      run_first_comb       <= arrive_comb;
      run_emit_gi128       <= slots[head].desc.gi128;
      run_emit_first_phase <= first_phase_held;
      run_emit_first_comb  <= first_comb_held;
      run_cpe              <= in_desc.cpe;
      run_woff             <= derotation_woff(in_desc.woff, in_desc.gi128, manual);
      out_desc             <= slots[head].desc;
      out_two_d            <= !head_closed || slots[head].two_d;
      out_flushed          <= head_closed;
    end else if (start_flush) begin
      run_arrive           <= 1'b0;
      run_emit             <= 1'b1;
      run_two_d            <= slots[head].two_d;
      run_join             <= 1'b0;
      run_emit_bank        <= slots[head].bank;
      run_emit_lmod        <= slots[head].desc.lidx[1:0];
      run_emit_pos         <= slots[head].pos;
      run_ahead            <= slots[head].ahead;
      run_emit_exp         <= slots[head].desc.exponent;
      run_read_base        <= slot_base(head);
      run_gi128            <= slots[head].desc.gi128;
      run_first_phase      <= first_phase_held;
      run_first_comb       <= first_comb_held;
      run_emit_gi128       <= slots[head].desc.gi128;
      run_emit_first_phase <= first_phase_held;
      run_emit_first_comb  <= first_comb_held;
      out_desc             <= slots[head].desc;
      out_two_d            <= slots[head].two_d;
      out_flushed          <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol sequence
  // ---------------------------------------------------------------------------
  logic flush_done;
  logic close_break;
  logic close_flush;
  logic close_timeline;

  assign flush_done = flush_fire && flush_span == span_t'(SPAN_CELLS - 1);
  assign close_break = first_seen && est_2d && setup_done && !(restart_flush && held != '0) &&
                       breaks;
  assign close_flush = (restart_flush && held != '0) || idle_flush;
  assign close_timeline = close_break || close_flush;

  // Closing: the open slots keep their timeline's length, place and bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < HOLD_SLOTS; n++) begin
        slots[n] <= '0;
      end
    end else if (close_timeline) begin
      for (int n = 0; n < HOLD_SLOTS; n++) begin
        if (slot_age(HOLD_SLOT_W'(n), head) < held && !slots[n].closed) begin
          slots[n].closed <= 1'b1;
          slots[n].two_d  <= timeline == HOLD_POS_W'(DY);
          slots[n].ahead  <= 2'(held - 1'b1 - slot_age(HOLD_SLOT_W'(n), head));
          slots[n].bank   <= bank;
        end
      end
    end else if (start_arrival) begin
      slots[write_slot].desc   <= in_desc;
      slots[write_slot].pos    <= timeline;
      slots[write_slot].closed <= 1'b0;
      slots[write_slot].two_d  <= 1'b0;
      slots[write_slot].ahead  <= '0;
      slots[write_slot].bank   <= bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      head           <= '0;
      held           <= '0;
      timeline       <= '0;
      open_held      <= '0;
      bank           <= 1'b0;
      previous_lmod  <= '0;
      previous_gi128 <= 1'b0;
      in_desc        <= '0;
      flush_span     <= '0;
      flushed        <= '0;
      two_d_last     <= 1'b0;
      flush_event    <= 1'b0;
    end else begin
      flush_event <= 1'b0;
      if (close_timeline) begin
        flush_event <= open_held != '0;
        open_held   <= '0;
        timeline    <= '0;
        if (timeline == HOLD_POS_W'(DY)) begin
          bank <= !bank;
        end
      end
      unique case (state)
        ST_IDLE: begin
          if (close_flush) begin
            state <= ST_FLUSH_WAIT;
          end else if (first_seen && !est_2d) begin
            in_desc     <= cells.desc;
            flush_event <= cells.desc.flush;
            state       <= cells.desc.preamble ? ST_PASS : ST_PASS_REQ;
            if (!cells.desc.preamble) begin
              two_d_last <= 1'b0;
            end
          end else if (first_seen && setup_done) begin
            in_desc <= cells.desc;
            state   <= ST_START;
          end
        end
        ST_PASS_REQ: begin
          if (arrive.req_ready) begin
            state <= ST_PASS;
          end
        end
        ST_PASS: begin
          if (fire && cells.last) begin
            state <= ST_IDLE;
          end
        end
        ST_START: begin
          if (start_pass) begin
            state <= ST_PASS;
          end else if (start_arrival) begin
            state          <= ST_ARRIVE_REQ;
            timeline       <= (timeline == HOLD_POS_W'(DY)) ? timeline : timeline + 1'b1;
            previous_lmod  <= in_desc.lidx[1:0];
            previous_gi128 <= in_desc.gi128;
            if (held != HOLD_COUNT_W'(HOLD_SLOTS) || head_closed) begin
              open_held <= open_held + 1'b1;
            end
            if (emit_closed) begin
              flushed    <= flushed + 1'b1;
              two_d_last <= slots[head].two_d;
            end else if (held == HOLD_COUNT_W'(HOLD_SLOTS)) begin
              two_d_last <= 1'b1;
            end
          end
        end
        ST_ARRIVE_REQ: begin
          if (arrive.req_ready) begin
            state <= ST_ARRIVE;
          end
        end
        ST_ARRIVE: begin
          if (fire && cells.last) begin
            state <= ST_IDLE;
            if (held == HOLD_COUNT_W'(HOLD_SLOTS)) begin
              head <= slot_next(head);
            end else begin
              held <= held + 1'b1;
            end
          end
        end
        ST_FLUSH_WAIT: begin
          if (start_flush) begin
            state      <= ST_FLUSH_RUN;
            flush_span <= '0;
            flushed    <= flushed + 1'b1;
            two_d_last <= slots[head].two_d;
          end
        end
        default: begin
          if (flush_fire) begin
            flush_span <= flush_span + 1'b1;
          end
          if (flush_done) begin
            head  <= slot_next(head);
            held  <= held - 1'b1;
            state <= (held != 2'd1) ? ST_FLUSH_WAIT : ST_IDLE;
          end
        end
      endcase
    end
  end

  // Restart: the held symbols leave once the last symbol released before it
  // has arrived, because no later symbol of the old run will come.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_pending <= 1'b0;
      restart_seq     <= '0;
      arrived_seq     <= '0;
      arrived_any     <= 1'b0;
    end else begin
      if (fire && cells.last) begin
        arrived_seq <= in_desc.seq;
        arrived_any <= 1'b1;
      end
      if (restart) begin
        restart_pending <= released_any;
        restart_seq     <= released_seq;
      end else if (restart_flush || (first_seen && cells.desc.flush &&
                                     cells.desc.seq != restart_seq)) begin
        restart_pending <= 1'b0;
      end
    end
  end

  // Idle clocks while symbols are held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (cells.valid || held == '0 || state != ST_IDLE) begin
      idle_count <= '0;
    end else if (!(&idle_count)) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Class stream requests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_pending <= 1'b0;
    end else if ((start_arrival && held == HOLD_COUNT_W'(HOLD_SLOTS)) || start_flush) begin
      emit_pending <= 1'b1;
    end else if (emit.req_ready) begin
      emit_pending <= 1'b0;
    end
  end

  assign arrive.req_valid     = rst_n && (state == ST_PASS_REQ || state == ST_ARRIVE_REQ);
  assign arrive.req_lmod      = in_desc.lidx[1:0];
  assign arrive.req_gi128     = in_desc.gi128;
  assign arrive.req_rc_enable = in_desc.rc_enable;

  assign emit.req_valid       = rst_n && emit_pending;
  assign emit.req_lmod        = out_desc.lidx[1:0];
  assign emit.req_gi128       = out_desc.gi128;
  assign emit.req_rc_enable   = out_desc.rc_enable;

  // ---------------------------------------------------------------------------
  // Pipeline and its input
  // ---------------------------------------------------------------------------
  logic       pipe_enable;
  logic       pipe_in_valid;
  span_t      pipe_in_span;
  logic       push;
  hold_cell_t push_data;
  logic       space_next;
  logic       pass_fire;

  assign flush_fire = rst_n && (state == ST_FLUSH_RUN) && pipe_enable;
  assign pass_fire = rst_n && (state == ST_PASS) && cells.valid && out.ready &&
                     (in_desc.preamble || arrive.valid);
  assign fire = pass_fire ||
                (rst_n && (state == ST_ARRIVE) && cells.valid && arrive.valid && pipe_enable);
  assign pipe_in_valid = flush_fire || (state == ST_ARRIVE && fire);
  assign pipe_in_span = (state == ST_FLUSH_RUN) ? flush_span : cells.span;

  // Cells without a first cell outside a symbol are dropped
  assign cells.ready = fire || (rst_n && state == ST_IDLE && cells.valid && !cells.first);
  assign arrive.ready = fire && !(state == ST_PASS && in_desc.preamble);

  cpd_est_hold_pipe u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run_arrive          (run_arrive),
      .run_emit            (run_emit),
      .run_two_d           (run_two_d),
      .run_join            (run_join),
      .run_arrive_bank     (run_arrive_bank),
      .run_emit_bank       (run_emit_bank),
      .run_arrive_lmod     (run_arrive_lmod),
      .run_emit_lmod       (run_emit_lmod),
      .run_emit_pos        (run_emit_pos),
      .run_ahead           (run_ahead),
      .run_arrive_exp      (run_arrive_exp),
      .run_emit_exp        (run_emit_exp),
      .run_write_base      (run_write_base),
      .run_read_base       (run_read_base),
      .run_gi128           (run_gi128),
      .run_first_phase     (run_first_phase),
      .run_first_comb      (run_first_comb),
      .run_emit_gi128      (run_emit_gi128),
      .run_emit_first_phase(run_emit_first_phase),
      .run_emit_first_comb (run_emit_first_comb),
      .run_cpe             (run_cpe),
      .run_woff            (run_woff),
      .first_carrier       (first_carrier),
      .kmin                (kmin),
      .kmax                (kmax),
      .notch               (notch),
      .enable              (pipe_enable),
      .in_valid            (pipe_in_valid),
      .in_span             (pipe_in_span),
      .in_i                (cells.i),
      .in_q                (cells.q),
      .in_sign             (arrive.sign),
      .busy                (pipe_busy),
      .push                (push),
      .push_data           (push_data),
      .space_next          (space_next)
  );

  // ---------------------------------------------------------------------------
  // Emitted cells joined with the emitted class stream
  // ---------------------------------------------------------------------------
  hold_cell_t head_cell;
  logic       pop;

  cpd_est_fifo #(
      .DEPTH  (HOLD_FIFO_DEPTH),
      .WIDTH  ($bits(hold_cell_t)),
      .OUT_REG(1'b1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (head_cell),
      .count    (fifo_count)
  );

  logic emit_valid;

  assign emit_valid = rst_n && fifo_count != '0 && !emit_pending && emit.valid;
  assign pop = (state != ST_PASS) && emit_valid && out.ready;
  assign emit.ready = pop;

  // The pipeline registers its own copies of the space flag from the next count
  assign space_next = (fifo_count + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop)) <=
                      FIFO_COUNT_W'(HOLD_FIFO_DEPTH - HOLD_STAGES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_busy <= 1'b0;
    end else if (start_flush || (start_arrival && held == HOLD_COUNT_W'(HOLD_SLOTS))) begin
      out_busy <= 1'b1;
    end else if (pop && head_cell.span == span_t'(SPAN_CELLS - 1)) begin
      out_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output merge
  // ---------------------------------------------------------------------------
  always_comb begin
    if (state == ST_PASS) begin
      out.valid       = rst_n && cells.valid && (in_desc.preamble || arrive.valid);
      out.i           = cells.i;
      out.q           = cells.q;
      out.span        = cells.span;
      out.first       = cells.first;
      out.last        = cells.last;
      out.desc        = cells.desc;
      out.cls         = in_desc.preamble ? CLS_DATA : arrive.cls;
      out.sign        = !in_desc.preamble && arrive.sign;
      out.two_d       = 1'b0;
      out.flushed     = 1'b0;
      out.pilot_valid = 1'b0;
      out.pilot_i     = '0;
      out.pilot_q     = '0;
    end else begin
      out.valid       = emit_valid;
      out.i           = head_cell.i;
      out.q           = head_cell.q;
      out.span        = head_cell.span;
      out.first       = head_cell.span == '0;
      out.last        = head_cell.span == span_t'(SPAN_CELLS - 1);
      out.desc        = out_desc;
      out.cls         = emit.cls;
      out.sign        = emit.sign;
      out.two_d       = out_two_d;
      out.flushed     = out_flushed;
      out.pilot_valid = head_cell.pilot_valid;
      out.pilot_i     = head_cell.pilot_i;
      out.pilot_q     = head_cell.pilot_q;
    end
  end

endmodule
