// =============================================================================
// cpd_meas.sv : measurement unit, MER, ingress and echo profile
// =============================================================================

module cpd_meas
  import cpd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          cpd_cfg_if.meas   cfg_bus,
          cpd_eqc_if.mon    cells,
          cpd_cir_if.meas   cir,
          cpd_rdwin_if.meas rdwin
);

  localparam logic [1:0] SPACE_MER = 2'd0;
  localparam logic [1:0] SPACE_ECHO = 2'd1;
  localparam logic [1:0] SPACE_INGRESS = 2'd2;
  localparam int unsigned FLAG_WORDS_USED = (KL1 + 31) / 32;

  // ---------------------------------------------------------------------------
  // Window requests
  // ---------------------------------------------------------------------------
  logic        mer_read;
  logic        profile_read;
  logic        ingress_read;
  logic        answer_q;
  logic [ 1:0] space_q;
  logic [11:0] addr_q;
  logic [31:0] mer_rdata;
  logic [31:0] ingress_rdata;
  logic [31:0] profile_rdata;
  logic [11:0] group_count;
  logic        ingress_ready;
  logic        profile_ready;

  assign mer_read     = rdwin.req && (rdwin.space == SPACE_MER);
  assign profile_read = rdwin.req && (rdwin.space == SPACE_ECHO);
  assign ingress_read = rdwin.req && (rdwin.space == SPACE_INGRESS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
      space_q  <= SPACE_MER;
      addr_q   <= '0;
    end else begin
      answer_q <= rdwin.req;
      if (rdwin.req) begin
        space_q <= rdwin.space;
        addr_q  <= rdwin.addr;
      end
    end
  end

  // Words that no update has written read 0
  always_comb begin
    rdwin.rsp_valid = answer_q;
    rdwin.rsp_data  = '0;
    unique case (space_q)
      SPACE_MER: begin
        if (addr_q < group_count) begin
          rdwin.rsp_data = mer_rdata;
        end
      end
      SPACE_ECHO: begin
        if (profile_ready) begin
          rdwin.rsp_data = profile_rdata;
        end
      end
      SPACE_INGRESS: begin
        if (ingress_ready && addr_q < 12'(FLAG_WORDS_USED)) begin
          rdwin.rsp_data = ingress_rdata;
        end
      end
      default: rdwin.rsp_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // MER and ingress
  // ---------------------------------------------------------------------------
  logic        mer_event;
  logic        ingress_event;
  logic [15:0] periods;
  logic [11:0] ingress_count;

  // Seen by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        mer_evaluating;
  logic        accumulating;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_meas_mer u_mer (
      .clk              (clk),
      .rst_n            (rst_n),
      .group_size       (cfg_bus.cfg.mer_group),
      .qam_log2         (cfg_bus.cfg.mer_qam_log2),
      .average_log2     (cfg_bus.cfg.mer_avg),
      .ingress_threshold(cfg_bus.cfg.ingress_threshold),
      .cell_take        (cells.valid && cells.ready),
      .cell_first       (cells.first),
      .cell_preamble    (cells.desc.preamble),
      .cell_class       (cells.cls),
      .cell_erased      (cells.erased),
      .cell_span        (cells.span),
      .cell_i           (cells.i),
      .cell_q           (cells.q),
      .mer_read         (mer_read),
      .ingress_read     (ingress_read),
      .read_addr        (rdwin.addr),
      .mer_rdata        (mer_rdata),
      .ingress_rdata    (ingress_rdata),
      .group_count      (group_count),
      .ingress_ready    (ingress_ready),
      .periods          (periods),
      .ingress_count    (ingress_count),
      .mer_event        (mer_event),
      .ingress_event    (ingress_event),
      .evaluating       (mer_evaluating),
      .accumulating     (accumulating)
  );

  // ---------------------------------------------------------------------------
  // Echo profile
  // ---------------------------------------------------------------------------
  logic       [ 9:0] main_bin;
  logic       [15:0] main_level;
  echo_peak_t [ 2:0] echo;
  logic       [ 3:0] updates;
  logic       [11:0] delay_spread;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              echo_evaluating;
  logic              echo_accumulating;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_meas_echo u_echo (
      .clk          (clk),
      .rst_n        (rst_n),
      .average_log2 (cfg_bus.cfg.echo_avg),
      .threshold    (cfg_bus.cfg.echo_threshold),
      .bin_width    (cfg_bus.cfg.echo_bin_width),
      .cir_valid    (cir.cir_valid),
      .cir_ready    (cir.cir_ready),
      .cir_i        (cir.cir_i),
      .cir_q        (cir.cir_q),
      .cir_bin      (cir.cir_bin),
      .cir_last     (cir.cir_last),
      .cir_exponent (cir.cir_exponent),
      .cir_abort    (cir.cir_abort),
      .profile_read (profile_read),
      .read_addr    (rdwin.addr[9:0]),
      .profile_rdata(profile_rdata),
      .profile_ready(profile_ready),
      .main_bin     (main_bin),
      .main_level   (main_level),
      .echo         (echo),
      .updates      (updates),
      .delay_spread (delay_spread),
      .evaluating   (echo_evaluating),
      .accumulating (echo_accumulating)
  );

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg_bus.meas_status               = '0;
    cfg_bus.meas_status.delay_spread  = delay_spread;
    cfg_bus.meas_status.ingress_any   = (ingress_count != '0);
    cfg_bus.meas_status.ingress_count = ingress_count;
    cfg_bus.meas_status.mer_periods   = periods;
    cfg_bus.meas_status.main_bin      = main_bin;
    cfg_bus.meas_status.echo_updates  = updates;
    cfg_bus.meas_status.main_level    = main_level;
    cfg_bus.meas_status.echo          = echo;
  end

  always_comb begin
    cfg_bus.meas_events             = '0;
    cfg_bus.meas_events[EV_MER]     = mer_event;
    cfg_bus.meas_events[EV_INGRESS] = ingress_event;
  end

endmodule
