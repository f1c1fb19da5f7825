// =============================================================================
// cpd_regs.sv : APB4 register file, S0 table and datapath reset
// =============================================================================

module cpd_regs
  import cpd_pkg::*;
  import cpd_regs_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic             [APB_ADDR_W-1:0] paddr,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic             [          31:0] pwdata,
    input  logic             [           3:0] pstrb,
    input  logic             [           2:0] pprot,
    output logic             [          31:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    input  logic             [ INST_ID_W-1:0] inst_id,
    output logic                              irq,
    output logic                              dp_rst_n,
    input  logic                              elem_valid,
    input  logic                              boundary,
           cpd_cfg_if.regs                    cfg_bus,
           cpd_s0_if.regs                     s0_arrive,
           cpd_s0_if.regs                     s0_emit,
           cpd_rdwin_if.regs                  rdwin
);

  localparam int unsigned SOFT_RESET_CLOCKS = 4;
  localparam int unsigned SOFT_COUNT_W = 3;
  localparam int unsigned WAIT_COUNT_W = $clog2(rdwin.RDWIN_MAX_WAIT + 1);
  localparam int unsigned COUNT_W = 32;

  typedef enum logic [1:0] {
    APB_IDLE   = 2'd0,
    APB_S0     = 2'd1,
    APB_WINDOW = 2'd2
  } apb_state_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  // address decode
  reg_index_t                           reg_index;
  cfg_index_t                           cfg_index;
  logic             [COUNT_INDEX_W-1:0] count_index;
  logic                                 in_cfg;
  logic                                 in_count;
  logic             [   S0_INDEX_W-1:0] s0_word;
  logic                                 in_reg;
  logic                                 in_s0;
  logic                                 in_mer;
  logic                                 in_echo;
  logic                                 in_ing;
  logic                                 in_window;
  logic                                 reg_mapped;
  logic                                 reg_read_only;
  logic             [       WORD_W-1:0] read_word;
  logic             [       WORD_W-1:0] write_mask;
  carrier_t                             window_start_next;
  logic                                 window_start_illegal;

  // APB slave
  apb_state_e                           apb_state_q;
  logic                                 setup;
  logic                                 setup_error;
  logic                                 write_commit;
  logic                                 reg_write;
  logic                                 ready_q;
  logic                                 error_q;
  logic             [       WORD_W-1:0] rdata_q;
  logic                                 s0_done;
  logic             [       WORD_W-1:0] s0_rdata;
  logic                                 win_req_q;
  logic             [              1:0] win_space_q;
  logic             [  WIN_INDEX_W-1:0] win_addr_q;
  logic             [ WAIT_COUNT_W-1:0] win_wait_q;
  logic                                 unused_pprot;

  // configuration
  logic             [       WORD_W-1:0] cfg_word_q           [   CFG_WORDS];
  logic             [       WORD_W-1:0] cfg_word_d           [   CFG_WORDS];
  logic             [       WORD_W-1:0] cfg_unit             [   CFG_WORDS];
  logic             [    NUM_NOTCH-1:0] notch_active_q;

  // Decoded words. Their reserved bits and the fields that other words carry
  // are left unused on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_reg_t                            write_ctrl;
  status_reg_t                          write_status;
  ctrl_reg_t                            ctrl_live;
  ctrl_reg_t                            ctrl_next;
  ctrl_reg_t                            ctrl_unit;
  man_ctrl_reg_t                        man_ctrl;
  fe_ctrl_reg_t                         fe_ctrl;
  pair_reg_t                            fe_dc;
  pair_reg_t                            fe_iq;
  pair_reg_t                            fe_agc;
  loop_shift_reg_t                      loop_shift;
  pair_reg_t                            acq_thresh;
  timeout_a_reg_t                       timeout_a;
  timeout_b_reg_t                       timeout_b;
  lock_thresh_reg_t                     lock_thresh;
  mer_ctrl_reg_t                        mer_ctrl;
  meas_ctrl_reg_t                       meas_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  // datapath reset
  logic                                 soft_write;
  logic             [ SOFT_COUNT_W-1:0] soft_count_q;
  logic             [ SOFT_COUNT_W-1:0] soft_count_d;
  logic                                 run_next;
  logic                                 dp_rst_n_q;
  logic                                 shadow_load;
  logic                                 s0_free;

  // events
  logic             [        IRQ_W-1:0] seq_events;
  logic             [        IRQ_W-1:0] event_any;
  logic             [        IRQ_W-1:0] irq_status_q;
  logic             [        IRQ_W-1:0] irq_enable_q;
  logic                                 irq_q;
  logic                                 input_rate_error_q;
  logic                                 overrun_error_q;
  logic             [      COUNT_W-1:0] count_q              [NUM_COUNTERS];
  status_reg_t                          status_word;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  assign reg_index = paddr[REG_INDEX_W+1:2];
  assign cfg_index = paddr[CFG_INDEX_W+1:2];
  assign count_index = COUNT_INDEX_W'(reg_index - IDX_COUNT_FIRST);
  assign s0_word = paddr[S0_INDEX_W+1:2];
  assign in_reg = (paddr <= REG_LIMIT);
  assign in_s0     = (paddr[APB_ADDR_W-1:S0_INDEX_W+2] == S0_BASE[APB_ADDR_W-1:S0_INDEX_W+2])
                   && (s0_word < S0_INDEX_W'(S0_WORDS));
  assign in_mer = (paddr >= MER_BASE) && (paddr <= MER_LIMIT);
  assign in_echo = (paddr >= ECHO_BASE) && (paddr <= ECHO_LIMIT);
  assign in_ing = (paddr >= ING_BASE) && (paddr <= ING_LIMIT);
  assign in_window = in_mer || in_echo || in_ing;
  assign in_cfg = (reg_index[REG_INDEX_W-1] == 1'b0);
  assign in_count = (reg_index >= IDX_COUNT_FIRST) && (reg_index <= IDX_COUNT_LAST);

  always_comb begin
    reg_mapped    = 1'b1;
    reg_read_only = 1'b0;
    if (in_cfg) begin
      reg_mapped    = (cfg_index == IDX_ID) || (cfg_mask(cfg_index) != '0);
      reg_read_only = (cfg_index == IDX_ID);
    end else if (in_count) begin
      reg_mapped = 1'b1;
    end else begin
      unique case (reg_index)
        IDX_STATUS, IDX_IRQ_STATUS, IDX_IRQ_ENABLE: reg_read_only = 1'b0;
        IDX_NOTCH_STAT,
        IDX_FE_DC_STAT,
        IDX_FE_IQ_STAT,
        IDX_FE_AGC_STAT,
        IDX_TS_STAT,
        IDX_TS_CFO,
        IDX_FFT_STAT,
        IDX_PILOT_STAT,
        IDX_ACQ_STAT,
        IDX_LOOP_STAT,
        IDX_LOOP_CFO,
        IDX_LOOP_SCO,
        IDX_EST_STAT,
        IDX_MEAS_STAT,
        IDX_FMT_STAT,
        IDX_LOCK_STAT,
        IDX_MER_STAT,
        IDX_ECHO_MAIN,
        IDX_ECHO_FIRST,
        IDX_ECHO_FIRST + 7'd1,
        IDX_ECHO_LAST,
        IDX_IRQ_PENDING:
        reg_read_only = 1'b1;
        default: reg_mapped = 1'b0;
      endcase
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_write_mask
    assign write_mask[8*b+:8] = {8{pstrb[b]}};
  end

  assign write_ctrl = ctrl_reg_t'(pwdata & write_mask);
  assign write_status = status_reg_t'(pwdata & write_mask);

  // WINDOW_START check on the merged value
  assign window_start_next = carrier_t'((cfg_word_q[IDX_WINDOW_START] & ~write_mask)
                                        | (pwdata & write_mask));
  assign window_start_illegal = in_cfg && (cfg_index == IDX_WINDOW_START)
      && ((window_start_next < WINDOW_START_MIN) || (window_start_next > WINDOW_START_MAX));

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    status_word                  = '0;
    status_word.inst_id          = inst_id;
    status_word.seq_state        = cfg_bus.seq_state;
    status_word.loops_open       = cfg_bus.loops_open;
    status_word.dp_running       = dp_rst_n_q;
    status_word.s0_free          = s0_free;
    status_word.timing_lock      = cfg_bus.lock_status.timing_lock;
    status_word.freq_lock        = cfg_bus.lock_status.freq_lock;
    status_word.frame_lock       = cfg_bus.lock_status.frame_lock;
    status_word.input_rate_error = input_rate_error_q;
    status_word.overrun_error    = overrun_error_q;
  end

  always_comb begin
    read_word = '0;
    if (in_cfg) begin
      read_word = (cfg_index == IDX_ID) ? {ID_DEVICE, ID_MAJOR, ID_MINOR} : cfg_word_q[cfg_index];
    end else if (in_count) begin
      read_word = count_q[count_index];
    end else begin
      unique case (reg_index)
        IDX_STATUS: read_word = status_word;
        IDX_NOTCH_STAT: read_word = {{(WORD_W - NUM_NOTCH) {1'b0}}, notch_active_q};
        IDX_FE_DC_STAT: read_word = {cfg_bus.fe_status.dc_q, cfg_bus.fe_status.dc_i};
        IDX_FE_IQ_STAT: read_word = {cfg_bus.fe_status.iq_phase, cfg_bus.fe_status.iq_gain};
        IDX_FE_AGC_STAT: begin
          read_word = {14'd0, cfg_bus.fe_status.agc_geared, cfg_bus.fe_status.agc_settled,
                       cfg_bus.fe_status.agc_gain};
        end
        IDX_TS_STAT: begin
          read_word = ts_stat_reg_t'{
              timing: cfg_bus.ts_status.timing,
              gi128: cfg_bus.ts_status.gi128,
              guard_found: cfg_bus.ts_status.guard_found,
              default: '0
          };
        end
        IDX_TS_CFO: read_word = {cfg_bus.ts_status.corr_metric, cfg_bus.ts_status.frac_cfo};
        IDX_FFT_STAT: begin
          read_word = fft_stat_reg_t'{
              cir_skips: cfg_bus.fft_status.cir_skips,
              overrun_sticky: cfg_bus.fft_status.overrun_sticky,
              exponent: cfg_bus.fft_status.exponent,
              default: '0
          };
        end
        IDX_PILOT_STAT: read_word = {31'd0, cfg_bus.pilot_status.ready};
        IDX_ACQ_STAT: begin
          read_word = acq_stat_reg_t'{
              preamble_last: cfg_bus.acq_status.preamble_last,
              lidx: cfg_bus.acq_status.lidx,
              int_valid: cfg_bus.acq_status.int_valid,
              lmod: cfg_bus.acq_status.lmod,
              int_cfo: cfg_bus.acq_status.int_cfo,
              default: '0
          };
        end
        IDX_LOOP_STAT: begin
          read_word = loop_stat_reg_t'{
              cpe: cfg_bus.loop_status.cpe,
              settled: cfg_bus.loop_status.settled,
              clock_lock: cfg_bus.loop_status.clock_lock,
              carrier_lock: cfg_bus.loop_status.carrier_lock,
              default: '0
          };
        end
        IDX_LOOP_CFO: read_word = {{(WORD_W - NCO_W) {1'b0}}, cfg_bus.loop_status.cfo};
        IDX_LOOP_SCO: read_word = cfg_bus.loop_status.sco;
        IDX_EST_STAT: begin
          read_word = {7'd0, cfg_bus.est_status.two_d, cfg_bus.est_status.flushed,
                       cfg_bus.est_status.grid_drops, {(8 - FCLASS_W) {1'b0}},
                       cfg_bus.est_status.fclass};
        end
        IDX_MEAS_STAT: begin
          read_word = meas_stat_reg_t'{
              ingress_any: cfg_bus.meas_status.ingress_any,
              delay_spread: cfg_bus.meas_status.delay_spread,
              default: '0
          };
        end
        IDX_FMT_STAT: begin
          read_word = fmt_stat_reg_t'{
              fill_lo: cfg_bus.fmt_status.fill_lo,
              level: cfg_bus.fmt_status.level,
              default: '0
          };
        end
        IDX_MER_STAT: begin
          read_word = mer_stat_reg_t'{
              ingress_count: cfg_bus.meas_status.ingress_count,
              periods: cfg_bus.meas_status.mer_periods,
              default: '0
          };
        end
        IDX_ECHO_MAIN: begin
          read_word = echo_main_reg_t'{
              level: cfg_bus.meas_status.main_level,
              updates: cfg_bus.meas_status.echo_updates,
              bin: cfg_bus.meas_status.main_bin,
              default: '0
          };
        end
        IDX_ECHO_FIRST, IDX_ECHO_FIRST + 7'd1, IDX_ECHO_LAST: begin
          read_word = echo_peak_reg_t'{
              level: cfg_bus.meas_status.echo[reg_index-IDX_ECHO_FIRST].level,
              valid: cfg_bus.meas_status.echo[reg_index-IDX_ECHO_FIRST].valid,
              delay: cfg_bus.meas_status.echo[reg_index-IDX_ECHO_FIRST].delay,
              default: '0
          };
        end
        IDX_LOCK_STAT: read_word = {16'd0, cfg_bus.lock_status.phase_error};
        IDX_IRQ_STATUS: read_word = {{(WORD_W - IRQ_W) {1'b0}}, irq_status_q};
        IDX_IRQ_ENABLE: read_word = {{(WORD_W - IRQ_W) {1'b0}}, irq_enable_q};
        IDX_IRQ_PENDING: read_word = {{(WORD_W - IRQ_W) {1'b0}}, irq_status_q & irq_enable_q};
        default: read_word = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------

  // Every access is decoded in its setup cycle and answered from registers, so
  // a register access has no wait state.
  assign setup        = psel && !penable && (apb_state_q == APB_IDLE);
  assign write_commit = psel && penable && pwrite && ready_q && !error_q;
  assign reg_write    = write_commit && in_reg;
  assign s0_free      = !ctrl_live.rc_enable && !dp_rst_n_q;

  always_comb begin
    setup_error = 1'b0;
    if (in_reg) begin
      setup_error = !reg_mapped || (pwrite && (reg_read_only || window_start_illegal));
    end else if (in_s0) begin
      setup_error = pwrite && !s0_free;
    end else if (in_window) begin
      // Judged by the datapath reset of the access cycle, where the request goes out
      setup_error = pwrite || !run_next;
    end else begin
      setup_error = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      ready_q     <= 1'b0;
      error_q     <= 1'b0;
      rdata_q     <= '0;
      win_req_q   <= 1'b0;
      win_space_q <= SPACE_MER;
      win_addr_q  <= '0;
      win_wait_q  <= '0;
    end else begin
      ready_q   <= 1'b0;
      error_q   <= 1'b0;
      win_req_q <= 1'b0;
      unique case (apb_state_q)
        APB_IDLE: begin
          if (setup) begin
            if (setup_error) begin
              ready_q <= 1'b1;
              error_q <= 1'b1;
              rdata_q <= '0;
            end else if (in_reg) begin
              ready_q <= 1'b1;
              rdata_q <= pwrite ? '0 : read_word;
            end else if (in_s0) begin
              apb_state_q <= APB_S0;
            end else begin
              apb_state_q <= APB_WINDOW;
              win_req_q   <= 1'b1;
              win_wait_q  <= '0;
              win_addr_q  <= paddr[WIN_INDEX_W+1:2];
              if (in_mer) begin
                win_space_q <= SPACE_MER;
              end else if (in_echo) begin
                win_space_q <= SPACE_ECHO;
              end else begin
                win_space_q <= SPACE_ING;
              end
            end
          end
        end
        APB_S0: begin
          if (s0_done) begin
            apb_state_q <= APB_IDLE;
            ready_q     <= 1'b1;
            rdata_q     <= pwrite ? '0 : s0_rdata;
          end
        end
        APB_WINDOW: begin
          if (rdwin.rsp_valid) begin
            apb_state_q <= APB_IDLE;
            ready_q     <= 1'b1;
            rdata_q     <= rdwin.rsp_data;
          end else if (win_wait_q == WAIT_COUNT_W'(rdwin.RDWIN_MAX_WAIT)) begin
            apb_state_q <= APB_IDLE;
            ready_q     <= 1'b1;
            error_q     <= 1'b1;
            rdata_q     <= '0;
          end else begin
            win_wait_q <= win_wait_q + 1'b1;
          end
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  assign pready = ready_q;
  assign pslverr = error_q;
  assign prdata = rdata_q;
  assign unused_pprot = ^pprot;

  // Window addresses are word indices within each window
  assign rdwin.req = win_req_q;
  assign rdwin.space = win_space_q;
  assign rdwin.addr   = (win_space_q == SPACE_MER) ? win_addr_q :
                        (win_space_q == SPACE_ECHO) ? WIN_INDEX_W'(win_addr_q[ECHO_INDEX_W-1:0]) :
                        WIN_INDEX_W'(win_addr_q[ING_INDEX_W-1:0]);

  // ---------------------------------------------------------------------------
  // S0 table
  // ---------------------------------------------------------------------------
  cpd_regs_s0 u_s0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s0_arrive(s0_arrive),
      .s0_emit  (s0_emit),
      .apb_req  (apb_state_q == APB_S0),
      .apb_write(pwrite),
      .apb_word (s0_word),
      .apb_wdata(pwdata),
      .apb_strb (pstrb),
      .apb_done (s0_done),
      .apb_rdata(s0_rdata)
  );

  // ---------------------------------------------------------------------------
  // Configuration words
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < CFG_WORDS; w++) begin : g_cfg
    localparam cfg_index_t INDEX = cfg_index_t'(w);
    localparam logic [WORD_W-1:0] MASK = cfg_mask(INDEX);
    localparam logic [WORD_W-1:0] RESET = cfg_reset(INDEX);

    if (MASK != '0) begin : g_word
      always_comb begin
        cfg_word_d[w] = cfg_word_q[w];
        if (reg_write && in_cfg && (cfg_index == INDEX)) begin
          cfg_word_d[w] = (cfg_word_q[w] & ~(MASK & write_mask)) | (pwdata & MASK & write_mask);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          cfg_word_q[w] <= RESET;
        end else begin
          cfg_word_q[w] <= cfg_word_d[w];
        end
      end

      // Static words are copied only while the datapath is in reset and stays
      // in reset for at least one more clock, so no unit leaves reset on the
      // same edge as its configuration changes.
      if (cfg_static(INDEX)) begin : g_static
        logic [WORD_W-1:0] shadow_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            shadow_q <= RESET;
          end else if (shadow_load) begin
            shadow_q <= cfg_word_d[w];
          end
        end
        assign cfg_unit[w] = shadow_q;
      end else begin : g_dynamic
        assign cfg_unit[w] = cfg_word_q[w];
      end
    end else begin : g_none
      assign cfg_word_q[w] = '0;
      assign cfg_word_d[w] = '0;
      assign cfg_unit[w]   = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath reset
  // ---------------------------------------------------------------------------
  assign ctrl_live  = ctrl_reg_t'(cfg_word_q[IDX_CTRL]);
  assign ctrl_next  = ctrl_reg_t'(cfg_word_d[IDX_CTRL]);
  assign soft_write = reg_write && in_cfg && (cfg_index == IDX_CTRL) && write_ctrl.soft_reset;

  always_comb begin
    soft_count_d = soft_count_q;
    if (soft_write) begin
      soft_count_d = SOFT_COUNT_W'(SOFT_RESET_CLOCKS - 1);
    end else if (soft_count_q != '0) begin
      soft_count_d = soft_count_q - 1'b1;
    end
  end

  // Release needs the enable and an idle soft-reset count both now and next,
  // which delays the rising edge by one clock behind the shadow copy.
  assign run_next = rst_n && ctrl_live.enable && ctrl_next.enable
                  && (soft_count_q == '0) && (soft_count_d == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_count_q <= '0;
      dp_rst_n_q   <= 1'b0;
    end else begin
      soft_count_q <= soft_count_d;
      dp_rst_n_q   <= run_next;
    end
  end

  // The units take their reset from this register alone, so they enter the
  // hard reset a clock after rst_n and the port drives no reset tree.
  assign shadow_load = !dp_rst_n_q && !run_next;
  assign dp_rst_n    = dp_rst_n_q;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  cpd_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_next      (run_next),
      .manual        (ctrl_unit.manual),
      .gi128         (ctrl_unit.gi128),
      .elem_valid    (elem_valid),
      .boundary      (boundary),
      .agc_settled   (cfg_bus.fe_status.agc_settled),
      .int_valid     (cfg_bus.acq_status.int_valid),
      .timing_lock   (cfg_bus.lock_status.timing_lock),
      .freq_lock     (cfg_bus.lock_status.freq_lock),
      .frame_lock    (cfg_bus.lock_status.frame_lock),
      .loops_settled (cfg_bus.loop_status.settled),
      .timeout_agc   (timeout_a.agc),
      .timeout_timing(timeout_a.timing),
      .timeout_cfo   (timeout_a.cfo),
      .timeout_frame (timeout_b.frame),
      .timeout_pullin(timeout_a.pullin),
      .timeout_fill  (timeout_b.fill),
      .release_hold  (timeout_b.hold),
      .seq_state     (cfg_bus.seq_state),
      .loops_open    (cfg_bus.loops_open),
      .restart       (cfg_bus.restart),
      .restart_index (cfg_bus.restart_index),
      .run_framed    (cfg_bus.run_framed),
      .release_open  (cfg_bus.release_open),
      .release_from  (cfg_bus.release_from),
      .drain_open    (cfg_bus.drain_open),
      .drain_from    (cfg_bus.drain_from),
      .seq_events    (seq_events)
  );

  // ---------------------------------------------------------------------------
  // Configuration to the units
  // ---------------------------------------------------------------------------
  assign ctrl_unit                = ctrl_reg_t'(cfg_unit[IDX_CTRL]);
  assign man_ctrl                 = man_ctrl_reg_t'(cfg_unit[IDX_MAN_CTRL]);
  assign fe_ctrl                  = fe_ctrl_reg_t'(cfg_unit[IDX_FE_CTRL]);
  assign fe_dc                    = pair_reg_t'(cfg_unit[IDX_FE_DC]);
  assign fe_iq                    = pair_reg_t'(cfg_unit[IDX_FE_IQ]);
  assign fe_agc                   = pair_reg_t'(cfg_unit[IDX_FE_AGC]);
  assign loop_shift               = loop_shift_reg_t'(cfg_unit[IDX_LOOP_SHIFT]);
  assign acq_thresh               = pair_reg_t'(cfg_unit[IDX_ACQ_THRESH]);
  assign timeout_a                = timeout_a_reg_t'(cfg_unit[IDX_TIMEOUT_A]);
  assign timeout_b                = timeout_b_reg_t'(cfg_unit[IDX_TIMEOUT_B]);
  assign lock_thresh              = lock_thresh_reg_t'(cfg_unit[IDX_LOCK_THRESH]);
  assign mer_ctrl                 = mer_ctrl_reg_t'(cfg_unit[IDX_MER_CTRL]);
  assign meas_ctrl                = meas_ctrl_reg_t'(cfg_unit[IDX_MEAS_CTRL]);

  // control
  assign cfg_bus.cfg.enable       = ctrl_live.enable;
  assign cfg_bus.cfg.rc_enable    = ctrl_live.rc_enable;
  assign cfg_bus.cfg.bw6          = ctrl_unit.bw6;
  assign cfg_bus.cfg.guard_auto   = ctrl_unit.guard_auto;
  assign cfg_bus.cfg.gi128        = ctrl_unit.gi128;
  assign cfg_bus.cfg.est_2d       = ctrl_unit.est_2d;
  assign cfg_bus.cfg.manual       = ctrl_unit.manual;

  // window and notches
  assign cfg_bus.cfg.window_start = carrier_t'(cfg_unit[IDX_WINDOW_START]);
  assign cfg_bus.cfg.kmin         = carrier_t'(cfg_unit[IDX_KMIN]);
  assign cfg_bus.cfg.kmax         = carrier_t'(cfg_unit[IDX_KMAX]);

  // A reversed notch is disabled here, once for every unit. The enable is
  // loaded with the static copy, so the compare stays off the units' paths.
  for (genvar n = 0; n < NUM_NOTCH; n++) begin : g_notch
    carrier_t start_next;
    carrier_t stop_next;

    assign start_next = carrier_t'(cfg_word_d[IDX_NOTCH_FIRST+2*n]);
    assign stop_next  = carrier_t'(cfg_word_d[IDX_NOTCH_FIRST+2*n+1]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        notch_active_q[n] <= 1'b0;
      end else if (shadow_load) begin
        notch_active_q[n] <= cfg_word_d[IDX_NOTCH_ENABLE][n] && (start_next <= stop_next);
      end
    end

    assign cfg_bus.cfg.notch[n].enable = notch_active_q[n];
    assign cfg_bus.cfg.notch[n].start  = carrier_t'(cfg_unit[IDX_NOTCH_FIRST+2*n]);
    assign cfg_bus.cfg.notch[n].stop   = carrier_t'(cfg_unit[IDX_NOTCH_FIRST+2*n+1]);
  end

  // manual values
  assign cfg_bus.cfg.man_timing = TIMING_W'(cfg_unit[IDX_MAN_TIMING]);
  assign cfg_bus.cfg.man_nco = NCO_W'(cfg_unit[IDX_MAN_NCO]);
  assign cfg_bus.cfg.man_step = STEP_W'(cfg_unit[IDX_MAN_STEP]);
  assign cfg_bus.cfg.man_lmod = man_ctrl.man_lmod;
  assign cfg_bus.cfg.man_fclass = man_ctrl.man_fclass;
  assign cfg_bus.cfg.fclass_force = man_ctrl.fclass_force;

  // front end
  assign cfg_bus.cfg.dc_freeze = fe_ctrl.dc_freeze;
  assign cfg_bus.cfg.dc_override = fe_ctrl.dc_override;
  assign cfg_bus.cfg.iq_freeze = fe_ctrl.iq_freeze;
  assign cfg_bus.cfg.iq_override = fe_ctrl.iq_override;
  assign cfg_bus.cfg.agc_freeze = fe_ctrl.agc_freeze;
  assign cfg_bus.cfg.agc_override = fe_ctrl.agc_override;
  assign cfg_bus.cfg.dc_shift = fe_ctrl.dc_shift;
  assign cfg_bus.cfg.iq_shift = fe_ctrl.iq_shift;
  assign cfg_bus.cfg.agc_shift = fe_ctrl.agc_shift;
  assign cfg_bus.cfg.dc_i_value = fe_dc.low;
  assign cfg_bus.cfg.dc_q_value = fe_dc.high;
  assign cfg_bus.cfg.iq_gain_value = fe_iq.low;
  assign cfg_bus.cfg.iq_phase_value = fe_iq.high;
  assign cfg_bus.cfg.agc_gain_value = fe_agc.low;
  assign cfg_bus.cfg.agc_target = fe_agc.high;

  // tracking loops
  assign cfg_bus.cfg.cl_kp_shift = loop_shift.cl_kp_shift;
  assign cfg_bus.cfg.cl_ki_shift = loop_shift.cl_ki_shift;
  assign cfg_bus.cfg.sl_kp_shift = loop_shift.sl_kp_shift;
  assign cfg_bus.cfg.sl_ki_shift = loop_shift.sl_ki_shift;

  // thresholds and timeouts
  assign cfg_bus.cfg.preamble_threshold = acq_thresh.low;
  assign cfg_bus.cfg.guard_threshold = acq_thresh.high;
  assign cfg_bus.cfg.lock_threshold = lock_thresh.lock;
  assign cfg_bus.cfg.lock_count = lock_thresh.lock_count;
  assign cfg_bus.cfg.loss_count = lock_thresh.loss_count;
  assign cfg_bus.cfg.timeout_agc = timeout_a.agc;
  assign cfg_bus.cfg.timeout_timing = timeout_a.timing;
  assign cfg_bus.cfg.timeout_cfo = timeout_a.cfo;
  assign cfg_bus.cfg.timeout_frame = timeout_b.frame;
  assign cfg_bus.cfg.timeout_pullin = timeout_a.pullin;
  assign cfg_bus.cfg.timeout_fill = timeout_b.fill;
  assign cfg_bus.cfg.release_hold = timeout_b.hold;

  // measurement
  assign cfg_bus.cfg.mer_group = mer_ctrl.group;
  assign cfg_bus.cfg.mer_qam_log2 = mer_ctrl.qam_log2;
  assign cfg_bus.cfg.mer_avg = meas_ctrl.mer_avg;
  assign cfg_bus.cfg.echo_avg = meas_ctrl.echo_avg;
  assign cfg_bus.cfg.ingress_threshold = meas_ctrl.ingress_threshold;
  assign cfg_bus.cfg.echo_threshold = meas_ctrl.echo_threshold;
  assign cfg_bus.cfg.echo_bin_width = cfg_unit[IDX_ECHO_CTRL][15:0];

  // ---------------------------------------------------------------------------
  // Events, sticky errors and interrupt
  // ---------------------------------------------------------------------------
  assign event_any = seq_events | cfg_bus.fe_events | cfg_bus.ts_events | cfg_bus.fft_events
                   | cfg_bus.pilot_events | cfg_bus.acq_events | cfg_bus.loop_events
                   | cfg_bus.est_events | cfg_bus.meas_events | cfg_bus.fmt_events;

  // A write-1-to-clear meeting a new event on the same bit leaves it set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q       <= '0;
      irq_enable_q       <= '0;
      irq_q              <= 1'b0;
      input_rate_error_q <= 1'b0;
      overrun_error_q    <= 1'b0;
    end else begin
      irq_status_q <= irq_status_q | event_any;
      if (reg_write && (reg_index == IDX_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~IRQ_W'(pwdata & write_mask)) | event_any;
      end
      if (reg_write && (reg_index == IDX_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~IRQ_W'(write_mask)) | IRQ_W'(pwdata & write_mask);
      end
      irq_q <= |(irq_status_q & irq_enable_q);

      input_rate_error_q <= input_rate_error_q || event_any[EV_INPUT_RATE];
      overrun_error_q    <= overrun_error_q || event_any[EV_OVERRUN];
      if (reg_write && (reg_index == IDX_STATUS)) begin
        input_rate_error_q <= (input_rate_error_q && !write_status.input_rate_error)
                            || event_any[EV_INPUT_RATE];
        overrun_error_q    <= (overrun_error_q && !write_status.overrun_error)
                            || event_any[EV_OVERRUN];
      end
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------

  // Any write clears a counter, and a clear beats an event in the same clock
  for (genvar e = 0; e < NUM_COUNTERS; e++) begin : g_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[e] <= '0;
      end else if (reg_write && in_count && (count_index == COUNT_INDEX_W'(e))) begin
        count_q[e] <= '0;
      end else if (event_any[e] && (count_q[e] != '1)) begin
        count_q[e] <= count_q[e] + 1'b1;
      end
    end
  end

endmodule
