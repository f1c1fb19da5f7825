// =============================================================================
// cpd_plan_chk.sv : test-plan cover points at the top level
// =============================================================================

module cpd_plan_chk
  import cpd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,

    // Registers and sequencer
    input cfg_t                            cfg,
    input seq_state_e                      seq_state,
    input logic                            restart,
    input logic            [    IRQ_W-1:0] irq_status,
    input logic            [    IRQ_W-1:0] events,
    input ts_status_t                      ts_status,
    input fft_status_t                     fft_status,

    // APB
    input logic            [APB_ADDR_W-1:0] paddr,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic            [         31:0] pwdata,
    input logic                            pready,
    input logic                            pslverr,

    // Loops and acquisition
    input logic                            int_valid,
    input logic                            slip_valid,
    input logic                            slip_late,
    input logic                            release_valid,
    input logic                            release_ready,
    input logic                            release_drop,
    input sym_desc_t                       release_desc,

    // CIR slot
    input logic                            cir_valid,
    input logic                            cir_ready,
    input logic                            cir_last,
    input logic                            cir_abort,

    // Read windows
    input logic                            window_req,
    input logic            [          1:0] window_space,
    input logic                            mer_evaluating,
    input logic                            echo_evaluating,

    // Formatter input
    input logic                            cells_valid,
    input logic                            cells_ready,
    input cell_class_e                     cells_cls,
    input span_t                           cells_span,

    // Output stream
    input logic                            m_axis_tvalid,
    input logic                            m_axis_tready
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL     = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_S0_FIRST = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] ADDR_S0_LAST  = 16'h1D4F;
  localparam int unsigned           CTRL_SOFT     = 1;

  // Clocks per symbol: 8 per elementary sample at 8 MHz, 32/3 rounded up at 6 MHz
  localparam int unsigned SYMBOL_8M_GI64  = (FFT_N + NG_1_64) * 8;
  localparam int unsigned SYMBOL_8M_GI128 = (FFT_N + NG_1_128) * 8;
  localparam int unsigned SYMBOL_6M_GI64  = ((FFT_N + NG_1_64) * 32 + 2) / 3;
  localparam int unsigned SYMBOL_6M_GI128 = ((FFT_N + NG_1_128) * 32 + 2) / 3;
  localparam int unsigned LOW_COUNT_W     = 17;

  // ---------------------------------------------------------------------------
  // Sequencer states
  // ---------------------------------------------------------------------------
  logic       after_reset;
  seq_state_e state_q;
  logic       entered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_reset <= 1'b1;
      state_q     <= SEQ_IDLE;
    end else begin
      after_reset <= 1'b0;
      state_q     <= seq_state;
    end
  end

  assign entered = after_reset || seq_state != state_q;

  c_state_idle :   cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_IDLE);
  c_state_agc :    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_AGC);
  c_state_timing : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_TIMING);
  c_state_cfo :    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_CFO);
  c_state_frame :  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_FRAME);
  c_state_pullin : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_PULLIN);
  c_state_fill :   cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_FILL);
  c_state_locked : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) entered && seq_state == SEQ_LOCKED);

  // ---------------------------------------------------------------------------
  // Acquisition events
  // ---------------------------------------------------------------------------
  // IRQ_STATUS is sticky, so each bit rises at the first event after a clear
  logic [IRQ_W-1:0] status_q;
  logic             int_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q    <= '0;
      int_valid_q <= 1'b0;
    end else begin
      status_q    <= irq_status;
      int_valid_q <= int_valid;
    end
  end

  c_timeout :   cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq_status[EV_TIMEOUT] && !status_q[EV_TIMEOUT]);
  c_lock :      cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq_status[EV_LOCK] && !status_q[EV_LOCK]);
  c_lock_lost : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq_status[EV_LOCK_LOST] && !status_q[EV_LOCK_LOST]);
  c_restart :   cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) restart);
  c_int_cfo :   cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) int_valid && !int_valid_q);
  c_slip_late : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) slip_valid && slip_late);
  c_slip_early : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) slip_valid && !slip_late);

  // ---------------------------------------------------------------------------
  // Released symbols
  // ---------------------------------------------------------------------------
  logic released;

  assign released = release_valid && release_ready && !release_drop;

  c_preamble_released : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) released && release_desc.preamble);
  c_guard_1_64 :        cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) released && !release_desc.gi128);
  c_guard_1_128 :       cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) released && release_desc.gi128);
  c_bandwidth_6m :      cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) released && cfg.bw6);
  c_flush :             cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) events[EV_FLUSH]);
  c_fft_overrun :       cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) events[EV_OVERRUN]);

  // ---------------------------------------------------------------------------
  // CIR slot
  // ---------------------------------------------------------------------------
  logic [CIR_SKIP_W-1:0] skips_q;

  always_ff @(posedge clk) begin
    if (!rst_n) skips_q <= '0;
    else skips_q <= fft_status.cir_skips;
  end

  c_cir_used :    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) cir_valid && cir_ready && cir_last && !cir_abort);
  c_cir_skipped : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) fft_status.cir_skips > skips_q);

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  logic access;
  logic soft_write;
  logic soft_write_q;

  assign access     = psel && penable && pready;
  assign soft_write = access && pwrite && !pslverr && paddr == ADDR_CTRL && pwdata[CTRL_SOFT];

  always_ff @(posedge clk) begin
    if (!rst_n) soft_write_q <= 1'b0;
    else soft_write_q <= soft_write;
  end

  c_s0_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    access && pwrite && pslverr && paddr >= ADDR_S0_FIRST && paddr <= ADDR_S0_LAST);

  // The datapath reset starts in the clock after the access
  c_soft_reset_held_beat :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (soft_write || soft_write_q) && m_axis_tvalid && !m_axis_tready);

  // Ingress flags are written by the MER evaluation
  c_window_read_in_update :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    window_req && (window_space == 2'd1 ? echo_evaluating : mer_evaluating));

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  logic                   guard_128;
  logic [LOW_COUNT_W-1:0] symbol_clocks;
  logic [LOW_COUNT_W-1:0] low_count;

  assign guard_128 = cfg.guard_auto ? ts_status.gi128 : cfg.gi128;

  always_comb begin
    unique case ({cfg.bw6, guard_128})
      2'b00:   symbol_clocks = LOW_COUNT_W'(SYMBOL_8M_GI64);
      2'b01:   symbol_clocks = LOW_COUNT_W'(SYMBOL_8M_GI128);
      2'b10:   symbol_clocks = LOW_COUNT_W'(SYMBOL_6M_GI64);
      default: symbol_clocks = LOW_COUNT_W'(SYMBOL_6M_GI128);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || m_axis_tready) low_count <= '0;
    else if (low_count != '1) low_count <= low_count + 1'b1;
  end

  c_ready_low_symbol : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) low_count == symbol_clocks);

  // ---------------------------------------------------------------------------
  // Notched cells
  // ---------------------------------------------------------------------------
  carrier_t carrier;
  logic     in_notch;

  assign carrier = cfg.window_start - CARRIER_W'(SPAN_MARGIN) + CARRIER_W'(cells_span);

  always_comb begin
    in_notch = 1'b0;
    for (int n = 0; n < NUM_NOTCH; n++) begin
      if (cfg.notch[n].enable && carrier >= cfg.notch[n].start && carrier <= cfg.notch[n].stop)
        in_notch = 1'b1;
    end
  end

  c_notch_cell_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cells_valid && cells_ready && in_notch && cells_cls == CLS_NULL);

endmodule
