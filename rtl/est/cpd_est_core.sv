// =============================================================================
// cpd_est_core.sv : channel estimator core behind the symbol timeline
// =============================================================================

module cpd_est_core
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          cpd_cfg_if.est          cfg_bus,
          cpd_est2d_if.core       held,
    input logic                   flush_event,
    input logic             [7:0] flushed,
    input logic                   two_d_last,
    input logic                   arrival,
    input seq_t                   arrival_seq,
          cpd_est_if.src          out,
          cpd_cir_if.est          cir,
          cpd_dc_if.est           dc
);

  localparam int unsigned REDUCE_MOD = DX_1_128 * DY;
  localparam int unsigned REDUCE_W = 8;
  localparam int unsigned BIT_COUNT_W = 5;
  localparam int unsigned BLOCK_W = BLOCK_POS_W + 1;
  localparam int unsigned HELD_ERASE = 12;  // symbols from the first report, frequency-only
  localparam int unsigned HELD_ERASE_2D = 24;
  localparam logic signed [DC_DISTANCE_W-1:0] HELD_FAR = 16;  // other side erased from here

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_START = 2'd1,
    ST_RUN   = 2'd2
  } state_e;

  // ---------------------------------------------------------------------------
  // First span carrier modulo 96, once after reset
  // ---------------------------------------------------------------------------
  // The window start is static while the datapath runs, so a bit-serial
  // remainder spends 20 clocks once instead of a divider.
  carrier_t                   first_carrier;
  logic     [BIT_COUNT_W-1:0] reduce_bit;
  logic     [   REDUCE_W-1:0] reduce_rem;
  logic     [   REDUCE_W-1:0] reduce_next;
  logic                       setup_done;
  logic     [BLOCK_POS_W-1:0] block_rem;
  logic     [    BLOCK_W-1:0] block_next;

  assign first_carrier = cfg_bus.cfg.window_start - CARRIER_W'(SPAN_MARGIN);
  assign reduce_next   = {reduce_rem[REDUCE_W-2:0], first_carrier[reduce_bit]};
  assign block_next    = {block_rem, first_carrier[reduce_bit]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduce_bit <= BIT_COUNT_W'(CARRIER_W - 1);
      reduce_rem <= '0;
      block_rem  <= '0;
      setup_done <= 1'b0;
    end else if (!setup_done) begin
      block_rem  <= BLOCK_POS_W'((block_next >= BLOCK_W'(KL1)) ? block_next - BLOCK_W'(KL1) :
                                 block_next);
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
  // First span carrier modulo 48, 24 and 12
  // ---------------------------------------------------------------------------
  logic [REDUCE_W-1:0] rem_48;
  logic [REDUCE_W-1:0] rem_24;
  logic [GRID_STEP_W-1:0] rem_12;

  assign rem_48 = (reduce_rem >= REDUCE_W'(48)) ? reduce_rem - REDUCE_W'(48) : reduce_rem;
  assign rem_24 = (rem_48 >= REDUCE_W'(24)) ? rem_48 - REDUCE_W'(24) : rem_48;
  assign rem_12 = GRID_STEP_W'((rem_24 >= REDUCE_W'(12)) ? rem_24 - REDUCE_W'(12) : rem_24);

  // ---------------------------------------------------------------------------
  // Measured delay spread
  // ---------------------------------------------------------------------------
  // The class follows the spread only once an echo evaluation has ended after
  // the reset, because the reported spread reads 0 before it.
  logic [3:0] echo_updates_seen;
  logic       spread_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      echo_updates_seen <= '0;
      spread_valid      <= 1'b0;
    end else if (cfg_bus.meas_status.echo_updates != echo_updates_seen) begin
      echo_updates_seen <= cfg_bus.meas_status.echo_updates;
      spread_valid      <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol settings from the first cell
  // ---------------------------------------------------------------------------
  state_e                       state;
  logic                         busy;
  logic                         symbol_start;
  sym_desc_t                    desc;
  woff_t                        front_woff;
  logic                         two_d;
  logic      [ GRID_STEP_W-1:0] step;
  logic      [ GRID_STEP_W-1:0] first_phase;
  logic      [ GRID_STEP_W-1:0] comb_step;
  logic      [ GRID_STEP_W-1:0] comb_phase;
  logic      [ GRID_STEP_W-1:0] dx;
  logic      [FCLASS_SEL_W-1:0] fclass;
  logic      [       TAU_W-1:0] tau;

  logic      [ GRID_STEP_W-1:0] new_comb_step;
  logic      [ GRID_STEP_W-1:0] new_dx;
  logic      [ GRID_STEP_W-1:0] new_step;
  logic      [ GRID_STEP_W-1:0] carrier_phase;
  logic      [ GRID_STEP_W-1:0] pilot_offset;
  logic      [ GRID_STEP_W-1:0] new_comb_phase;
  logic      [ GRID_STEP_W-1:0] new_first_phase;
  logic      [             1:0] step_index;
  logic      [FCLASS_SEL_W-1:0] measured_fclass;
  logic      [FCLASS_SEL_W-1:0] new_fclass;
  logic      [       TAU_W-1:0] tau_unit;

  assign new_dx = held.desc.gi128 ? GRID_STEP_W'(DX_1_128) : GRID_STEP_W'(DX_1_64);
  assign new_comb_step = held.desc.gi128 ? GRID_STEP_W'(DX_1_128 * DY) : GRID_STEP_W'(DX_1_64 * DY);
  assign new_step = held.two_d ? new_dx : new_comb_step;
  assign carrier_phase = held.desc.gi128 ? GRID_STEP_W'(reduce_rem) : GRID_STEP_W'(rem_48);
  assign pilot_offset = GRID_STEP_W'(held.desc.lidx[1:0]) * new_dx;
  assign new_comb_phase = (carrier_phase >= pilot_offset) ? carrier_phase - pilot_offset :
                          carrier_phase + new_comb_step - pilot_offset;
  assign new_first_phase = !held.two_d ? new_comb_phase :
                           held.desc.gi128 ? GRID_STEP_W'(rem_24) : rem_12;

  // Limits by P = 12, 24, 48, 96. On the Dx grid the centre delay is four times
  // longer, so every class range starts just below zero as on the Dx*Dy grid.
  assign step_index = {!held.two_d, held.desc.gi128};

  // Flushed symbols leave back to back, so an echo evaluation can end in the
  // middle of a flush. They take the spread of the last symbol emitted on
  // arrival, so their class does not depend on clocks.
  logic [SPREAD_W-1:0] kept_spread;
  logic                kept_valid;
  logic [SPREAD_W-1:0] spread;
  logic                spread_known;

  assign spread       = held.flushed ? kept_spread : cfg_bus.meas_status.delay_spread;
  assign spread_known = held.flushed ? kept_valid : spread_valid;

  always_comb begin
    if (spread <= CLASS_LIMIT[step_index][2]) begin
      measured_fclass = 2'd3;
    end else if (spread <= CLASS_LIMIT[step_index][1]) begin
      measured_fclass = 2'd2;
    end else if (spread <= CLASS_LIMIT[step_index][0]) begin
      measured_fclass = 2'd1;
    end else begin
      measured_fclass = 2'd0;
    end
  end

  always_comb begin
    if (cfg_bus.cfg.fclass_force) begin
      new_fclass = (cfg_bus.cfg.man_fclass > FCLASS_W'(3)) ? 2'd3 :
                   FCLASS_SEL_W'(cfg_bus.cfg.man_fclass);
    end else if (cfg_bus.cfg.est_2d && spread_known) begin
      new_fclass = measured_fclass;
    end else begin
      new_fclass = '0;
    end
  end

  assign tau_unit = held.desc.gi128 ? TAU_W'(NG_1_128 / 8) : TAU_W'(NG_1_64 / 8);

  logic              noise_busy;
  logic              residual_pending;
  logic [DROP_W-1:0] grid_drops;

  logic start_request;

  assign start_request = (state == ST_IDLE) && held.valid && held.first && !busy && setup_done &&
                         !noise_busy && !residual_pending;

  // ---------------------------------------------------------------------------
  // Symbol start, one registered copy per unit
  // ---------------------------------------------------------------------------
  // The start clears several hundred registers across the units. It is taken
  // from registers a clock after the decision, one copy for each unit, and the
  // first cell waits in the start state for that clock. The copies are equal at
  // every clock.
  localparam int unsigned START_CORE = 0;
  localparam int unsigned START_FRONT = 1;
  localparam int unsigned START_GRID = 2;
  localparam int unsigned START_BACK = 3;
  localparam int unsigned START_NOISE = 4;
  localparam int unsigned START_EXPORT = 5;
  localparam int unsigned START_COPIES = 6;

  logic [START_COPIES-1:0] start_copy;

  for (genvar c = 0; c < START_COPIES; c++) begin : g_start
    logic copy;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        copy <= 1'b0;
      end else begin
        copy <= start_request;
      end
    end

    assign start_copy[c] = copy;
  end

  assign symbol_start = start_copy[START_CORE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc        <= '0;
      front_woff  <= '0;
      two_d       <= 1'b0;
      step        <= GRID_STEP_W'(DX_1_64 * DY);
      first_phase <= '0;
      comb_step   <= GRID_STEP_W'(DX_1_64 * DY);
      comb_phase  <= '0;
      dx          <= GRID_STEP_W'(DX_1_64);
      fclass      <= '0;
      tau         <= '0;
    end else if (symbol_start) begin
      desc        <= held.desc;
      front_woff  <= derotation_woff(held.desc.woff, held.desc.gi128, cfg_bus.cfg.manual);
      two_d       <= held.two_d;
      step        <= new_step;
      first_phase <= new_first_phase;
      comb_step   <= new_comb_step;
      comb_phase  <= new_comb_phase;
      dx          <= new_dx;
      fclass      <= new_fclass;
      tau         <= (tau_unit * (TAU_W'(4) - TAU_W'(new_fclass))) << (held.two_d ? 2 : 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Held pilot near tuner 0 Hz, from the terms of the symbol's own window
  // ---------------------------------------------------------------------------
  logic                            term_held;
  carrier_t                        term_carrier;
  logic        [   TERM_REM_W-1:0] term_remainder;
  logic signed [DC_DISTANCE_W-1:0] term_distance;
  logic        [    DC_TURN_W-1:0] term_turn_64;
  logic        [    DC_TURN_W-1:0] term_turn_32;
  logic        [    DC_ZONE_W-1:0] term_zone;
  logic                            term_zone_near;
  span_t                           term_zone_first;
  span_t                           term_zone_last;

  cpd_est_terms u_terms (
      .clk          (clk),
      .rst_n        (rst_n),
      .term_valid   (dc.term_valid),
      .term_seq     (dc.term_seq),
      .term_held    (dc.term_held),
      .term_carrier (dc.term_carrier),
      .term_distance(dc.term_distance),
      .term_turn_64 (dc.term_turn_64),
      .term_turn_32 (dc.term_turn_32),
      .term_zone    (dc.term_zone),
      .first_carrier(first_carrier),
      .arrival      (arrival),
      .arrival_seq  (arrival_seq),
      .start        (symbol_start && !held.desc.preamble),
      .start_seq    (held.desc.seq),
      .held         (term_held),
      .carrier      (term_carrier),
      .remainder    (term_remainder),
      .distance     (term_distance),
      .turn_64      (term_turn_64),
      .turn_32      (term_turn_32),
      .zone         (term_zone),
      .zone_near    (term_zone_near),
      .zone_first   (term_zone_first),
      .zone_last    (term_zone_last)
  );

  carrier_t                        held_offset;
  logic        [   TERM_REM_W-1:0] held_rem_48;
  logic        [   TERM_REM_W-1:0] held_phase;
  logic        [   TERM_REM_W-1:0] own_phase;
  logic                            own_pilot;
  logic                            held_active;
  span_t                           held_span;
  logic                            report_enable;
  span_t                           held_other;
  logic                            held_far;
  logic signed [DC_DISTANCE_W-1:0] held_distance;
  logic        [    DC_TURN_W-1:0] held_turn;

  assign held_offset = term_carrier - first_carrier;

  // (k_h - Dx (l mod 4)) mod (Dx Dy) = 0
  assign held_rem_48 = (term_remainder >= TERM_REM_W'(48)) ? term_remainder - TERM_REM_W'(48) :
                       term_remainder;
  assign held_phase  = held.desc.gi128 ? term_remainder : held_rem_48;
  assign own_phase   = TERM_REM_W'(pilot_offset);
  assign own_pilot   = held_phase == own_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_active   <= 1'b0;
      report_enable <= 1'b0;
    end else if (symbol_start) begin
      held_active   <= term_held && held_offset < CARRIER_W'(SPAN_CELLS) && !held.desc.preamble;
      report_enable <= !cfg_bus.cfg.est_2d || own_pilot;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_start) begin
      held_span     <= span_t'(held_offset);
      held_other    <= term_distance[DC_DISTANCE_W-1] ? span_t'(held_offset + 1'b1) :
                       span_t'(held_offset - 1'b1);
      held_distance <= term_distance;
      held_far      <= term_distance >= HELD_FAR || term_distance <= -HELD_FAR;
      held_turn     <= held.desc.gi128 ? term_turn_32 : term_turn_64;
    end
  end

  // Data cells in the zone near 0 Hz, bounds clamped to the span
  logic  zone_active;
  span_t zone_first;
  span_t zone_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zone_active <= 1'b0;
    end else if (symbol_start) begin
      zone_active <= term_zone != '0 && term_zone_near && !held.desc.preamble;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_start) begin
      zone_first <= term_zone_first;
      zone_last  <= term_zone_last;
    end
  end

  // The carrier on the other side of 0 Hz carries DC that no report measures,
  // so its data cell is erased until the first ratios have applied.
  seq_t first_report;
  logic first_known;
  seq_t first_since;
  logic erase_known;
  logic held_erase;

  assign first_since = held.desc.seq - first_report;
  assign erase_known = first_known && !held.desc.flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_known <= 1'b0;
    end else if (symbol_start && !held.desc.preamble && held.desc.flush) begin
      first_known <= 1'b0;
    end else if (dc.report_valid && !first_known) begin
      first_known <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dc.report_valid && !first_known) begin
      first_report <= dc.report_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_erase <= 1'b0;
    end else if (symbol_start) begin
      held_erase <= !erase_known ||
                    first_since < seq_t'(cfg_bus.cfg.est_2d ? HELD_ERASE_2D : HELD_ERASE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_spread <= '0;
      kept_valid  <= 1'b0;
    end else if (symbol_start && !held.desc.preamble && !held.flushed) begin
      kept_spread <= cfg_bus.meas_status.delay_spread;
      kept_valid  <= spread_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol control
  // ---------------------------------------------------------------------------
  logic front_enable;
  logic fire;
  logic symbol_done;

  assign symbol_done = out.valid && out.ready && out.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      busy  <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start_request) begin
            state <= ST_START;
          end
        end
        ST_START: begin
          state <= ST_RUN;
        end
        default: begin
          if (fire && held.last) begin
            state <= ST_IDLE;
          end
        end
      endcase
      if (symbol_start) begin
        busy <= 1'b1;
      end else if (symbol_done) begin
        busy <= 1'b0;
      end
    end
  end

  // Cells that arrive outside a symbol are dropped until the next first cell
  assign fire = rst_n && (state == ST_RUN) && held.valid && front_enable;
  assign held.ready = fire || (rst_n && state == ST_IDLE && held.valid && !held.first);

  // The class and sign of the held cell, taken as it passes. An edge pilot is
  // present in every symbol, so the front end takes it as a continual pilot.
  logic held_continual;
  logic held_sign;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      held_continual <= 1'b0;
      held_sign      <= 1'b0;
    end else if (fire && held_active && held.span == held_span) begin
      held_continual <= held.cls == CLS_CP || held.cls == CLS_EDGE;
      held_sign      <= held.sign;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_bus.est_status <= '0;
      cfg_bus.est_events <= '0;
    end else begin
      cfg_bus.est_status.fclass     <= FCLASS_W'(fclass);
      cfg_bus.est_status.grid_drops <= grid_drops;
      cfg_bus.est_status.flushed    <= flushed;
      cfg_bus.est_status.two_d      <= two_d_last;
      cfg_bus.est_events            <= '0;
      cfg_bus.est_events[EV_FLUSH]  <= flush_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Input pipeline
  // ---------------------------------------------------------------------------
  logic                       line_push;
  line_t                      line_data;
  logic                       line_space;
  logic                       event_valid;
  logic                       event_ready;
  logic                       seg_start;
  logic                       edge_start;
  logic                       on_grid;
  logic                       continual;
  logic                       seg_end;
  logic                       edge_end;
  complex_t                   ls;
  span_t                      event_span;
  logic     [GRID_STEP_W-1:0] grid_phase;
  grid_t                      grid;

  cpd_est_front u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .symbol_start (start_copy[START_FRONT]),
      .preamble     (desc.preamble),
      .cpe          (desc.cpe),
      .woff         (front_woff),
      .first_carrier(first_carrier),
      .first_block  (block_rem),
      .step         (step),
      .first_phase  (first_phase),
      .kmin         (cfg_bus.cfg.kmin),
      .kmax         (cfg_bus.cfg.kmax),
      .notch        (cfg_bus.cfg.notch),
      .enable       (front_enable),
      .in_valid     (fire),
      .in_i         (held.i),
      .in_q         (held.q),
      .in_span      (held.span),
      .in_cls       (held.cls),
      .in_sign      (held.sign),
      .in_pilot     (held.pilot_valid),
      .in_pilot_i   (held.pilot_i),
      .in_pilot_q   (held.pilot_q),
      .line_push    (line_push),
      .line_data    (line_data),
      .line_space   (line_space),
      .event_valid  (event_valid),
      .event_ready  (event_ready),
      .seg_start    (seg_start),
      .edge_start   (edge_start),
      .on_grid      (on_grid),
      .continual    (continual),
      .seg_end      (seg_end),
      .edge_end     (edge_end),
      .ls           (ls),
      .event_span   (event_span),
      .grid_phase   (grid_phase),
      .grid         (grid)
  );

  // ---------------------------------------------------------------------------
  // Pilot grid
  // ---------------------------------------------------------------------------
  logic     [  BANK_PTR_W-1:0] bank_ptr;
  complex_t                    bank_data;
  logic                        bank_standout;
  level_t                      bank_level;
  logic     [BANK_COUNT_W-1:0] written;
  logic     [BANK_COUNT_W-1:0] released;
  logic                        segment_valid;
  segment_t                    segment;
  logic                        segment_pop;
  logic                        head_live;
  span_t                       head_stop;
  logic                        tail_live;
  span_t                       tail_start;

  logic     held_replaced;
  logic     held_paired;
  complex_t held_raw;
  complex_t held_fill;

  cpd_est_grid u_grid (
      .clk          (clk),
      .rst_n        (rst_n),
      .symbol_start (start_copy[START_GRID]),
      .held_active  (held_active),
      .held_span    (held_span),
      .held_replaced(held_replaced),
      .held_paired  (held_paired),
      .held_raw     (held_raw),
      .held_fill    (held_fill),
      .step         (step),
      .two_d        (two_d),
      .tau          (tau),
      .fclass       (fclass),
      .event_valid  (event_valid),
      .event_ready  (event_ready),
      .seg_start    (seg_start),
      .edge_start   (edge_start),
      .on_grid      (on_grid),
      .continual    (continual),
      .seg_end      (seg_end),
      .edge_end     (edge_end),
      .ls           (ls),
      .span         (event_span),
      .grid_phase   (grid_phase),
      .grid         (grid),
      .read_ptr     (bank_ptr),
      .read_data    (bank_data),
      .read_standout(bank_standout),
      .read_level   (bank_level),
      .written      (written),
      .released     (released),
      .segment_valid(segment_valid),
      .segment      (segment),
      .segment_pop  (segment_pop),
      .head_live    (head_live),
      .head_stop    (head_stop),
      .tail_live    (tail_live),
      .tail_start   (tail_start)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc.report_valid <= 1'b0;
    end else begin
      dc.report_valid <= held_replaced && held_paired && report_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (held_replaced) begin
      dc.report_seq    <= desc.seq;
      dc.report_raw_i  <= held_raw.i;
      dc.report_raw_q  <= held_raw.q;
      dc.report_fill_i <= held_fill.i;
      dc.report_fill_q <= held_fill.q;
      dc.report_continual <= held_continual;
      dc.report_distance  <= held_distance;
      dc.report_turn      <= held_turn;
    end
  end

  // ---------------------------------------------------------------------------
  // Held data cell, corrected by the last report
  // ---------------------------------------------------------------------------
  logic        held_correct;
  logic [6:0]  centre_low;
  fft_sample_t correct_i;
  fft_sample_t correct_q;

  assign centre_low = cfg_bus.cfg.window_start[6:0] + 7'(KL1 / 2);

  cpd_est_held_cell u_held_cell (
      .clk           (clk),
      .rst_n         (rst_n),
      .symbol_start  (symbol_start),
      .start_flush   (!held.desc.preamble && held.desc.flush),
      .seq           (desc.seq),
      .cpe           (desc.cpe),
      .exponent      (desc.exponent),
      .gi128         (desc.gi128),
      .two_d_mode    (cfg_bus.cfg.est_2d),
      .held_span     (held_span),
      .tau           (tau),
      .held_sign     (held_sign),
      .centre_low    (centre_low),
      .report_valid  (dc.report_valid),
      .report_raw_i  (dc.report_raw_i),
      .report_raw_q  (dc.report_raw_q),
      .report_fill_i (dc.report_fill_i),
      .report_fill_q (dc.report_fill_q),
      .report_seq    (dc.report_seq),
      .report_turn   (dc.report_turn),
      .correct       (held_correct),
      .correct_i     (correct_i),
      .correct_q     (correct_q)
  );

  // ---------------------------------------------------------------------------
  // Look-ahead line
  // ---------------------------------------------------------------------------
  logic  head_valid;
  line_t head;
  logic  head_pop;

  cpd_est_line u_line (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (line_push),
      .push_data (line_data),
      .space     (line_space),
      .head_valid(head_valid),
      .head      (head),
      .pop       (head_pop)
  );

  // ---------------------------------------------------------------------------
  // Noise variance
  // ---------------------------------------------------------------------------
  logic               noise_read;
  logic [GROUP_W-1:0] noise_group;
  logic [NOISE_W-1:0] noise_value;
  logic               residual_valid;
  logic               residual_skip;
  logic               residual_cp;
  logic               residual_replaced;
  logic               residual_measured;
  logic [NOISE_W-1:0] residual;
  logic               reference_valid;
  logic [NOISE_W-1:0] reference;

  cpd_est_noise u_noise (
      .clk              (clk),
      .rst_n            (rst_n),
      .symbol_start     (start_copy[START_NOISE]),
      .preamble         (desc.preamble),
      .exponent         (desc.exponent),
      .read             (noise_read),
      .read_group       (noise_group),
      .read_value       (noise_value),
      .residual_valid   (residual_valid),
      .residual_skip    (residual_skip),
      .residual_cp      (residual_cp),
      .residual_replaced(residual_replaced),
      .residual_measured(residual_measured),
      .residual         (residual),
      .busy             (noise_busy),
      .reference_valid  (reference_valid),
      .reference        (reference)
  );

  // ---------------------------------------------------------------------------
  // Grid export
  // ---------------------------------------------------------------------------
  logic                            export_write;
  logic        [EXPORT_ADDR_W-1:0] export_index;
  fft_sample_t                     export_i;
  fft_sample_t                     export_q;
  logic                            export_done;

  // Grids of flushed symbols are skipped, not dropped by timing
  cpd_est_export u_export (
      .clk         (clk),
      .rst_n       (rst_n),
      .symbol_start(start_copy[START_EXPORT]),
      .start_skip  (held.desc.preamble || held.flushed),
      .write       (export_write),
      .write_index (export_index),
      .write_i     (export_i),
      .write_q     (export_q),
      .done        (export_done),
      .drops       (grid_drops),
      .cir         (cir)
  );

  // ---------------------------------------------------------------------------
  // Interpolation and output
  // ---------------------------------------------------------------------------
  cpd_est_back u_back (
      .clk              (clk),
      .rst_n            (rst_n),
      .symbol_start     (start_copy[START_BACK]),
      .preamble         (desc.preamble),
      .step             (step),
      .first_phase      (first_phase),
      .two_d            (two_d),
      .comb_step        (comb_step),
      .comb_phase       (comb_phase),
      .dx               (dx),
      .fclass           (fclass),
      .tau              (tau),
      .desc             (desc),
      .head_valid       (head_valid),
      .head             (head),
      .pop              (head_pop),
      .read_ptr         (bank_ptr),
      .read_data        (bank_data),
      .read_standout    (bank_standout),
      .read_level       (bank_level),
      .written          (written),
      .released         (released),
      .segment_valid    (segment_valid),
      .segment          (segment),
      .segment_pop      (segment_pop),
      .head_live        (head_live),
      .head_stop        (head_stop),
      .tail_live        (tail_live),
      .tail_start       (tail_start),
      .noise_read       (noise_read),
      .noise_group      (noise_group),
      .noise_value      (noise_value),
      .noise_busy       (noise_busy),
      .residual_valid   (residual_valid),
      .residual_skip    (residual_skip),
      .residual_cp      (residual_cp),
      .residual_replaced(residual_replaced),
      .residual_measured(residual_measured),
      .residual         (residual),
      .reference_valid  (reference_valid),
      .reference        (reference),
      .residual_pending (residual_pending),
      .export_write     (export_write),
      .export_index     (export_index),
      .export_i         (export_i),
      .export_q         (export_q),
      .export_done      (export_done),
      .out              (out),
      .erase            (held_active && !held_correct),
      .correct          (held_active && held_correct),
      .correct_i        (correct_i),
      .correct_q        (correct_q),
      .erase_span       (held_span),
      .erase_other      (held_active && held_erase && held_far),
      .erase_other_span (held_other),
      .erase_zone       (zone_active),
      .erase_zone_first (zone_first),
      .erase_zone_last  (zone_last)
  );

endmodule
