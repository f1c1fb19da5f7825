// =============================================================================
// cpd_est_chk.sv : channel estimator handshake and buffer invariants
// =============================================================================

module cpd_est_chk
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    // cells and classes at the join
    input logic                           fire,
    input logic                           cell_ready,
    input logic                           class_ready,
    input logic                           class_request,
    input logic                           two_d,
    input logic                           held_two_d,
    input logic                           held_pilot,
    input logic        [ GRID_STEP_W-1:0] step,
    input logic        [ GRID_STEP_W-1:0] dx,
    input logic                           preamble,
    input span_t                          cell_span,
    input logic                           cell_first,
    input span_t                          class_span,
    input logic                           symbol_start,
    input logic                           busy,
    // input pipeline, stage 2
    input logic                           stage2_valid,
    input cell_class_e                    stage2_cls,
    input span_t                          stage2_span,
    input logic                           stage2_live,
    input logic                           stage2_edge,
    input logic                           stage2_seg_start,
    input logic                           stage2_seg_end,
    input logic        [ GRID_STEP_W-1:0] stage2_phase,
    // look-ahead line
    input logic                           line_push,
    input logic        [LINE_COUNT_W-1:0] line_count,
    input logic                           head_valid,
    input logic                           head_pop,
    // grid bank
    input logic        [BANK_COUNT_W-1:0] issued,
    input logic        [BANK_COUNT_W-1:0] written,
    input logic        [BANK_COUNT_W-1:0] released,
    input logic                           bank_load,
    input logic                           bank_shift,
    input logic        [BANK_COUNT_W-1:0] fetch,
    // noise
    input logic                           noise_read,
    input logic                           noise_busy,
    input logic                           residual_valid,
    input logic                           residual_pending,
    input logic                           noise_write_back,
    // grid export
    input logic                           grid_valid,
    input logic                           grid_ready,
    input logic                           grid_last,
    input logic        [ 2*FFT_W-1:0]     grid_data,
    input logic        [BANK_COUNT_W-1:0] stored,
    input logic                           predict_start,
    input logic                           predict_busy,
    input logic                           point_valid,
    input logic        [  BANK_PTR_W-1:0] point_slot,
    input logic                           segment_push,
    input logic        [             4:0] segment_count,
    input logic        [             5:0] out_committed,
    // flop FIFOs
    input logic                           line_queue_push,
    input logic                           line_queue_pop,
    input logic        [             1:0] line_queue_count,
    input logic                           segment_pop,
    input logic                           out_fifo_push,
    input logic                           out_fifo_pop,
    input logic        [             4:0] out_fifo_count,
    // output
    input logic                           out_valid,
    input logic                           out_ready,
    input span_t                          out_span,
    input logic                           out_first,
    input logic                           out_last,
    input est_sample_t                    out_h_i,
    input est_sample_t                    out_h_q,
    input fft_sample_t                    out_i,
    input fft_sample_t                    out_q,
    // held data cell
    input logic                           held_correct,
    input logic        [ROT_LATENCY+3:0]  correct_stage
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned WINDOW_FIRST = SPAN_MARGIN;
  localparam int unsigned WINDOW_END = SPAN_MARGIN + KL1;
  localparam int unsigned LINE_QUEUE_DEPTH = 2;
  localparam int unsigned OUT_FIFO_DEPTH = 16;
  localparam int unsigned OUTLIER_STAGES = 7;  // pilot outlier stages ahead of the bank

  logic in_window;

  assign in_window = stage2_span >= span_t'(WINDOW_FIRST) && stage2_span < span_t'(WINDOW_END);

  // ---------------------------------------------------------------------------
  // Nothing taken or requested in reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cell_ready && !class_ready && !class_request)
  else $error("estimator handshake active in reset");

  // ---------------------------------------------------------------------------
  // Join of cells and classes
  // ---------------------------------------------------------------------------
  a_join_span :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fire && !preamble |-> class_span == cell_span)
  else $error("class stream span %0d does not match cell span %0d", class_span, cell_span);

  // ---------------------------------------------------------------------------
  // Timeline cells and the grid step
  // ---------------------------------------------------------------------------
  a_two_d_constant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fire && !cell_first |-> held_two_d == two_d)
  else $error("span %0d: two_d changes inside a symbol", cell_span);

  a_pilot_two_d :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fire && held_pilot |-> two_d)
  else $error("span %0d: pilot value in a frequency-only symbol", cell_span);

  a_grid_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fire |-> (two_d ? step == dx : step == dx * DY) && (dx == DX_1_64 || dx == DX_1_128))
  else $error("grid step %0d does not match Dx %0d", step, dx);

  a_symbol_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) symbol_start |-> !busy && cell_first)
  else $error("symbol started while the previous one is in flight");

  // ---------------------------------------------------------------------------
  // Own segment rules against the pilot generator's classes
  // ---------------------------------------------------------------------------
  a_null_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage2_valid && !preamble && in_window |-> (stage2_cls == CLS_NULL) == !stage2_live)
  else $error("span %0d: null class and signal range disagree", stage2_span);

  a_scattered_grid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage2_valid && !preamble && stage2_cls == CLS_SP |-> stage2_phase == '0)
  else $error("span %0d: scattered pilot off the grid", stage2_span);

  a_grid_scattered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage2_valid && !preamble && !two_d && in_window && stage2_live && stage2_phase == '0 &&
    stage2_cls != CLS_EDGE && stage2_cls != CLS_CP |-> stage2_cls == CLS_SP)
  else $error("span %0d: grid carrier without a scattered pilot", stage2_span);

  a_edge_class :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage2_valid && !preamble && in_window && stage2_live |->
    (stage2_cls == CLS_EDGE) == stage2_edge)
  else $error("span %0d: edge class and own edge compare disagree", stage2_span);

  a_edge_border :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage2_valid && stage2_edge |-> stage2_seg_start || stage2_seg_end)
  else $error("span %0d: edge pilot inside a segment", stage2_span);

  a_segment_span_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage2_valid && (stage2_seg_start || stage2_seg_end) && !stage2_edge |->
    stage2_span == (stage2_seg_start ? '0 : span_t'(SPAN_CELLS - 1)))
  else $error("span %0d: segment border without an edge pilot", stage2_span);

  a_margin_class :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage2_valid && !preamble && !in_window |-> stage2_cls == CLS_MARGIN)
  else $error("span %0d: margin cell with a window class", stage2_span);

  // ---------------------------------------------------------------------------
  // Look-ahead line and grid bank
  // ---------------------------------------------------------------------------
  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    line_push |-> line_count < LINE_COUNT_W'(LINE_DEPTH))
  else $error("look-ahead line overflow");

  a_line_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_pop |-> head_valid)
  else $error("look-ahead line popped while empty");

  a_bank_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (issued - stored) <= BANK_COUNT_W'(ROT_LATENCY + 2 + OUTLIER_STAGES) &&
    (stored - written) <= BANK_COUNT_W'(BANK_DEPTH))
  else $error("grid bank written ahead of issue");

  a_bank_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (issued - released) <= BANK_COUNT_W'(BANK_DEPTH))
  else $error("grid bank overwrote an entry still in use");

  a_bank_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    bank_load || bank_shift |-> (fetch - released) < BANK_COUNT_W'(BANK_DEPTH) &&
                                (written - fetch) <= BANK_COUNT_W'(BANK_DEPTH) && written != fetch)
  else $error("filter read a grid entry that is not held");

  // A group read sees every residual of the groups before it and none of its own
  a_noise_read_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    noise_read |-> !residual_pending && !noise_busy && !residual_valid)
  else $error("group read while a residual was in flight");

  a_noise_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) noise_read |=> !residual_valid [* 3])
  else $error("residual within three clocks of a group read");

  a_noise_write_back :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) noise_write_back |-> !noise_read)
  else $error("group write-back met a group read");

  a_noise_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    symbol_start |-> !residual_pending && !noise_busy)
  else $error("symbol started with noise work of the symbol before");

  a_grid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    grid_valid && !grid_ready |=> grid_valid && $stable(grid_data) && $stable(grid_last))
  else $error("grid value withdrawn or changed before it was taken");

  // The noise averages take two clocks per residual
  a_residual_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) residual_valid |=> !residual_valid [* 2])
  else $error("residuals closer than the noise update");

  a_residual_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) residual_valid |-> residual_pending)
  else $error("residual without a pending pilot");

  a_predict_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    predict_start |-> !predict_busy)
  else $error("span-end prediction started while busy");

  // A predicted point replaces a continued one already in the bank and not yet read
  a_predict_point :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    point_valid |-> BANK_PTR_W'(BANK_PTR_W'(stored) - point_slot) != '0 &&
                    BANK_PTR_W'(point_slot - BANK_PTR_W'(written)) < BANK_PTR_W'(VIRTUAL_SIDE))
  else $error("predicted point at slot %0d with %0d stored", point_slot, stored);

  a_segment_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    segment_push |-> segment_count < 5'(SEG_DEPTH))
  else $error("segment record FIFO overflow");

  // ---------------------------------------------------------------------------
  // Flop FIFOs
  // ---------------------------------------------------------------------------
  a_line_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    line_queue_push |-> line_queue_count < 2'(LINE_QUEUE_DEPTH))
  else $error("look-ahead output queue overflow");

  a_line_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) line_queue_pop |-> line_queue_count != '0)
  else $error("look-ahead output queue popped while empty");

  a_segment_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) segment_pop |-> segment_count != '0)
  else $error("segment record FIFO popped while empty");

  a_out_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_fifo_push |-> out_fifo_count < 5'(OUT_FIFO_DEPTH))
  else $error("estimate output FIFO overflow");

  a_out_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_fifo_pop |-> out_fifo_count != '0)
  else $error("estimate output FIFO popped while empty");

  a_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_committed <= 6'(OUT_FIFO_DEPTH))
  else $error("filter committed more cells than its output FIFO holds");

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && !out_ready |=> out_valid && $stable(
      {out_span, out_h_i, out_h_q, out_i, out_q}
  ))
  else $error("estimate withdrawn or changed while stalled");

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid |-> out_first == (out_span == '0) && out_last == (out_span == span_t'(SPAN_CELLS - 1)))
  else $error("first or last flag on the wrong span");

  // The correction of a symbol is formed within its first clocks
  logic correct_formed;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      correct_formed <= 1'b0;
    end else if (correct_stage[ROT_LATENCY+3]) begin
      correct_formed <= 1'b1;
    end
  end

  a_held_correct_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    held_correct |-> correct_formed)
  else $error("held data cell corrected before its correction was formed");

  c_held_correct :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_correct);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && !out_ready);
  c_bank_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (issued - released) == BANK_COUNT_W'(BANK_DEPTH));

endmodule
