// =============================================================================
// cpd_fft_chk.sv : FFT engine buffer, handshake and order assertions
// =============================================================================

module cpd_fft_chk
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Buffer roles and accesses
    input logic          [  BUF_W-1:0] fill_id,
    input logic          [  BUF_W-1:0] result_id,
    input logic          [  BUF_W-1:0] spare_id,
    input result_state_e               result_state,
    input logic          [BUFFERS-1:0] fill_sel,
    input logic          [BUFFERS-1:0] load_sel,
    input logic          [BUFFERS-1:0] xread_sel,
    input logic          [BUFFERS-1:0] xwrite_sel,
    input logic          [BUFFERS-1:0] result_sel,
    input logic          [        1:0] fill_bank,
    input logic          [        1:0] load_bank,
    input logic          [        1:0] result_bank,

    // Transform
    input logic               fill_complete,
    input logic               accept_symbol,
    input logic               issue_valid,
    input logic               issue_first,
    input logic [STAGE_W-1:0] issue_stage,
    input logic               write_valid,
    input logic               xform_done,
    input logic               peak_valid,
    input logic               peak_first,

    // CIR slot
    input cir_state_e              cir_state,
    input logic                    cir_xform_start,
    input logic                    cir_xform_done,
    input logic                    grid_valid,
    input logic                    grid_ready,
    input logic                    cir_valid,
    input logic                    cir_ready,
    input fft_sample_t             cir_i,
    input fft_sample_t             cir_q,
    input logic        [      9:0] cir_bin,
    input logic                    cir_last,
    input logic        [EXP_W-1:0] cir_exponent,
    input logic                    cir_abort,

    // Drain FIFO
    input logic [2:0] drain_fill,
    input logic [2:0] drain_credit,

    // Ports
    input logic                    probe_req,
    input logic                    probe_take,
    input logic                    drain_req,
    input logic                    probe_rsp_valid,
    input logic                    release_valid,
    input logic                    release_ready,
    input sym_desc_t               release_desc,
    input logic                    release_drop,
    input logic                    cells_valid,
    input logic                    cells_ready,
    input fft_sample_t             cells_i,
    input fft_sample_t             cells_q,
    input span_t                   cells_span,
    input logic                    cells_first,
    input logic                    cells_last,
    input sym_desc_t               cells_desc,
    input logic        [IRQ_W-1:0] fft_events
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned BFLY_TOTAL = STAGES * BFLY_COUNT;
  localparam int unsigned CIR_BFLY_TOTAL = (STAGES - CIR_FIRST_STAGE) * CIR_BFLY_COUNT;
  localparam int unsigned DRAIN_DEPTH = 4;

  logic drop_take;

  assign drop_take = release_valid && release_ready && release_drop;

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  a_roles_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fill_id != result_id && fill_id != spare_id && result_id != spare_id
    && fill_id < BUF_W'(BUFFERS) && result_id < BUF_W'(BUFFERS) && spare_id < BUF_W'(BUFFERS))
  else $error("cpd_fft_chk: buffer roles are not a permutation");

  for (genvar u = 0; u < BUFFERS; u++) begin : g_buffer
    a_fill_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_sel[u] |-> fill_id == BUF_W'(u))
    else $error("cpd_fft_chk: input writes buffer %0d it does not own", u);

    a_xform_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      xread_sel[u] || xwrite_sel[u] |-> fill_id != BUF_W'(u)
                                        && (result_state == RES_BUSY
                                            || (result_state == RES_IDLE && cir_state == CIR_XFORM)))
    else $error("cpd_fft_chk: transform touches buffer %0d outside its pass", u);

    a_result_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      result_sel[u] |-> result_id == BUF_W'(u)
                       && (result_state == RES_HELD || result_state == RES_DRAIN
                           || (result_state == RES_IDLE && cir_state == CIR_STREAM)))
    else $error("cpd_fft_chk: result read of buffer %0d while not held", u);

    a_load_owner :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load_sel[u] |-> spare_id == BUF_W'(u) && result_state == RES_IDLE
                     && (cir_state == CIR_LOAD || cir_state == CIR_XFORM))
    else $error("cpd_fft_chk: grid written to buffer %0d outside the CIR load", u);

    a_buffer_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
        {fill_sel[u], load_sel[u], xread_sel[u], xwrite_sel[u], result_sel[u]}
    ))
    else $error("cpd_fft_chk: buffer %0d used by two owners in one clock", u);

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_bank_once :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
          {
            fill_sel[u] && fill_bank == 2'(b),
            load_sel[u] && load_bank == 2'(b),
            xread_sel[u],
            xwrite_sel[u],
            result_sel[u] && result_bank == 2'(b)
          }
      ))
      else $error("cpd_fft_chk: bank %0d of buffer %0d accessed twice", b, u);
    end
  end

  // ---------------------------------------------------------------------------
  // Transform length
  // ---------------------------------------------------------------------------
  int unsigned issued;
  int unsigned written;

  always_ff @(posedge clk) begin
    if (!rst_n || accept_symbol) begin
      issued  <= 0;
      written <= 0;
    end else begin
      issued  <= issued + int'(issue_valid);
      written <= written + int'(write_valid);
    end
  end

  a_done_after_stages :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    xform_done |-> issued == BFLY_TOTAL && written == BFLY_TOTAL)
  else $error("cpd_fft_chk: done after %0d issued, %0d written butterflies", issued, written);

  // The peak only takes outputs that were written the clock before
  logic peak_update;

  assign peak_update = peak_valid || peak_first;

  a_peak_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) peak_update |-> $past(write_valid))
  else $error("cpd_fft_chk: peak updated without a butterfly write");

  // A symbol transform starts two clocks after its accept, whatever the slot does
  a_accept_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    accept_symbol |-> ##2 issue_valid && issue_first && issue_stage == '0)
  else $error("cpd_fft_chk: symbol transform did not start two clocks after its accept");

  int unsigned cir_issued;
  int unsigned cir_written;

  always_ff @(posedge clk) begin
    if (!rst_n || cir_xform_start) begin
      cir_issued  <= 0;
      cir_written <= 0;
    end else begin
      cir_issued  <= cir_issued + int'(issue_valid);
      cir_written <= cir_written + int'(write_valid);
    end
  end

  a_cir_done_after_stages :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cir_xform_done |-> cir_issued == CIR_BFLY_TOTAL && cir_written == CIR_BFLY_TOTAL)
  else
    $error(
        "cpd_fft_chk: CIR done after %0d issued, %0d written butterflies", cir_issued, cir_written
    );

  a_cir_idle_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cir_state != CIR_IDLE |-> result_state == RES_IDLE)
  else $error("cpd_fft_chk: CIR slot in use while a symbol holds the buffers");

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) xform_done |-> result_state == RES_BUSY)
  else $error("cpd_fft_chk: done without a transform");

  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    accept_symbol |-> result_state == RES_IDLE || result_state == RES_DRAIN || drop_take)
  else $error("cpd_fft_chk: symbol accepted over a held result");

  // ---------------------------------------------------------------------------
  // Release and probe
  // ---------------------------------------------------------------------------
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_ready |-> result_state == RES_HELD)
  else $error("cpd_fft_chk: release ready without a held result");

  a_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_valid && !release_ready |=> $stable(
      {release_desc, release_drop}
  ))
  else $error("cpd_fft_chk: release descriptor or drop changed while waiting");

  // ---------------------------------------------------------------------------
  // Dropped release
  // ---------------------------------------------------------------------------
  a_drop_not_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    drop_take |=> result_state == RES_IDLE || result_state == RES_BUSY)
  else $error("cpd_fft_chk: dropped result went on to the drain");

  a_drop_frees :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drop_take && fill_complete |-> accept_symbol)
  else $error("cpd_fft_chk: symbol refused in the clock of a drop");

  a_probe_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) probe_req |-> result_state != RES_DRAIN)
  else $error("cpd_fft_chk: probe request during the drain");

  a_probe_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    probe_take && !drain_req |-> ##3 probe_rsp_valid)
  else $error("cpd_fft_chk: probe request without a response three clocks later");

  a_probe_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) probe_rsp_valid |-> $past(probe_take, 3))
  else $error("cpd_fft_chk: probe response without a request");

  // ---------------------------------------------------------------------------
  // Cell stream
  // ---------------------------------------------------------------------------
  span_t expected_span;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_span <= '0;
    end else if (cells_valid && cells_ready) begin
      expected_span <= cells_last ? span_t'(0) : cells_span + 1'b1;
    end
  end

  a_cells_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cells_valid && !cells_ready |=> cells_valid)
  else $error("cpd_fft_chk: cell valid withdrawn");

  a_cells_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cells_valid && !cells_ready |=> $stable(
      {cells_i, cells_q, cells_span, cells_first, cells_last, cells_desc}
  ))
  else $error("cpd_fft_chk: cell payload changed while waiting");

  a_cells_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cells_valid |-> cells_span == expected_span
                    && cells_first == (cells_span == '0)
                    && cells_last == (cells_span == span_t'(SPAN_CELLS - 1)))
  else $error("cpd_fft_chk: cell span %0d, expected %0d", cells_span, expected_span);

  a_cells_draining :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cells_valid |-> result_state == RES_DRAIN)
  else $error("cpd_fft_chk: cell outside the drain");

  // With ready held high a released result leaves within SPAN_CELLS + 3
  // clocks in the drain state.
  int unsigned drain_clocks;
  logic        drain_ready_all;

  always_ff @(posedge clk) begin
    if (!rst_n || result_state != RES_DRAIN) begin
      drain_clocks    <= 0;
      drain_ready_all <= 1'b1;
    end else begin
      drain_clocks    <= drain_clocks + 1;
      drain_ready_all <= drain_ready_all && cells_ready;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_state == RES_DRAIN && drain_ready_all |-> drain_clocks < SPAN_CELLS + 3)
  else $error("cpd_fft_chk: drain with ready high took more than %0d clocks", SPAN_CELLS + 3);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    drain_fill <= drain_credit && drain_credit <= 3'(DRAIN_DEPTH))
  else $error("cpd_fft_chk: drain FIFO holds %0d of %0d credits", drain_fill, drain_credit);

  // ---------------------------------------------------------------------------
  // CIR stream
  // ---------------------------------------------------------------------------
  logic [9:0] expected_bin;

  always_ff @(posedge clk) begin
    if (!rst_n || cir_abort) begin
      expected_bin <= '0;
    end else if (cir_valid && cir_ready) begin
      expected_bin <= cir_bin + 1'b1;
    end
  end

  a_grid_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(rst_n) |-> grid_ready)
  else $error("cpd_fft_chk: grid ready low out of reset");

  a_cir_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cir_valid && !cir_ready |=> cir_valid || cir_abort)
  else $error("cpd_fft_chk: CIR valid withdrawn without an abort");

  a_cir_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cir_valid && !cir_ready ##1 cir_valid |-> $stable(
      {cir_i, cir_q, cir_bin, cir_last, cir_exponent}
  ))
  else $error("cpd_fft_chk: CIR payload changed while waiting");

  a_cir_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cir_valid |-> cir_bin == expected_bin && cir_last == (cir_bin == 10'(CIR_N - 1)))
  else $error("cpd_fft_chk: CIR bin %0d, expected %0d", cir_bin, expected_bin);

  a_cir_streaming :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cir_valid |-> cir_state == CIR_STREAM)
  else $error("cpd_fft_chk: CIR bin outside the stream phase");

  a_cir_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cir_abort |-> !cir_valid)
  else $error("cpd_fft_chk: CIR valid together with the abort");

  a_grid_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(grid_valid))
  else $error("cpd_fft_chk: grid valid unknown");

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_events_overrun_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (fft_events & ~(IRQ_W'(1) << EV_OVERRUN)) == '0)
  else $error("cpd_fft_chk: event other than overrun");

endmodule
