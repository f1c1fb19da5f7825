// =============================================================================
// cpd_regs_chk.sv : register file, S0 port and datapath reset checker
// =============================================================================

module cpd_regs_chk
  import cpd_pkg::*;
#(
    parameter int unsigned S0_MAX_WAIT = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   psel,
    input logic                   penable,
    input logic                   pready,
    input logic                   irq,
    input logic                   dp_rst_n,
    input logic                   enable,
    input cfg_t                   cfg,
    input seq_state_e             seq_state,
    input logic                   loops_open,
    input logic                   loops_settled,
    input logic                   restart,
    input logic                   release_open,
    input logic                   drain_open,
    input logic       [IRQ_W-1:0] irq_status,
    input logic       [IRQ_W-1:0] irq_enable,
    input logic                   s0_wait,
    input logic                   window_wait,
    input logic                   arrive_req,
    input logic                   arrive_gnt,
    input logic       [      9:0] arrive_addr,
    input logic                   arrive_rsp_valid,
    input logic                   emit_req,
    input logic                   emit_gnt,
    input logic       [      9:0] emit_addr,
    input logic                   emit_rsp_valid,
    input logic                   rdwin_req,
    input logic                   rdwin_rsp_valid
);

  localparam int unsigned WAIT_W = 8;

  logic [                                                             WAIT_W-1:0] s0_wait_q;
  logic                                                                           manual;
  logic [$bits(cfg.window_start)*3+$bits(cfg.notch)+$bits(cfg.man_timing)+16-1:0] static_cfg;

  // Fields that units may sample only in datapath reset
  assign manual = cfg.manual;
  assign static_cfg = {
    cfg.bw6,
    cfg.guard_auto,
    cfg.gi128,
    cfg.est_2d,
    cfg.manual,
    cfg.window_start,
    cfg.kmin,
    cfg.kmax,
    cfg.notch,
    cfg.man_timing,
    cfg.mer_group,
    cfg.mer_qam_log2
  };

  // ---------------------------------------------------------------------------
  // Hard reset
  // ---------------------------------------------------------------------------
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |=> !pready)
  else $error("cpd_regs_chk: PREADY high after a reset cycle");

  a_reset_datapath :
  assert property (@(posedge clk) !rst_n |=> !dp_rst_n)
  else $error("cpd_regs_chk: datapath out of reset after a hard reset cycle");

  a_reset_irq :
  assert property (@(posedge clk) !rst_n |=> !irq)
  else $error("cpd_regs_chk: interrupt high after a reset cycle");

  // ---------------------------------------------------------------------------
  // APB answers only in the access phase
  // ---------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("cpd_regs_chk: PREADY outside an access cycle");

  // ---------------------------------------------------------------------------
  // Datapath reset and static configuration
  // ---------------------------------------------------------------------------
  a_disabled_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !dp_rst_n)
  else $error("cpd_regs_chk: datapath runs while disabled");

  a_static_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(static_cfg) |-> !dp_rst_n)
  else $error("cpd_regs_chk: static configuration changed while the datapath runs");

  a_static_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dp_rst_n) |-> $stable(static_cfg))
  else $error("cpd_regs_chk: static configuration changed on the release edge");

  a_dp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({dp_rst_n, irq, static_cfg}))
  else $error("cpd_regs_chk: datapath reset, interrupt or static configuration unknown");

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  a_seq_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_rst_n |-> seq_state == SEQ_IDLE)
  else $error("cpd_regs_chk: sequencer not idle in datapath reset");

  a_seq_manual :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_rst_n && manual |-> seq_state == SEQ_LOCKED && loops_open)
  else $error("cpd_regs_chk: manual mode not locked with open loops");

  a_seq_running :
  assert property (@(posedge clk) disable iff (!rst_n) dp_rst_n |-> seq_state != SEQ_IDLE)
  else $error("cpd_regs_chk: sequencer idle while the datapath runs");

  // A running walk moves one state on, or back to AGC with a restart
  a_seq_edges :
  assert property (@(posedge clk) disable iff (!rst_n) dp_rst_n && $past(
      dp_rst_n
  ) && !manual && (seq_state != $past(
      seq_state
  )) |-> (seq_state == SEQ_AGC && restart) || (3'(seq_state) == 3'($past(
      seq_state
  )) + 3'd1))
  else $error("cpd_regs_chk: sequencer skipped a state");

  a_seq_restart_agc :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart |-> !manual && seq_state == SEQ_AGC && loops_open && !release_open)
  else $error("cpd_regs_chk: restart without AGC, open loops and a closed release");

  a_seq_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !restart)
  else $error("cpd_regs_chk: restart longer than one clock");

  a_seq_loops_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !loops_open |-> !manual && seq_state inside {SEQ_FRAME, SEQ_PULLIN, SEQ_FILL, SEQ_LOCKED})
  else $error("cpd_regs_chk: loops closed before FRAME");

  // The loops stay open at the boundary that enters FRAME
  a_seq_frame_entry_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_rst_n && (seq_state == SEQ_FRAME) && ($past(seq_state) == SEQ_CFO) |-> loops_open)
  else $error("cpd_regs_chk: loops closed at the FRAME entry");

  a_seq_fill_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_rst_n && (seq_state == SEQ_FILL) && ($past(seq_state) == SEQ_PULLIN) |-> $past(
      loops_settled
  ))
  else $error("cpd_regs_chk: FILL entered before the loops' pull-in ended");

  a_seq_release_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_open |-> seq_state inside {SEQ_FRAME, SEQ_PULLIN, SEQ_FILL, SEQ_LOCKED})
  else $error("cpd_regs_chk: release open before FRAME");

  a_seq_drain_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_open |-> release_open && seq_state inside {SEQ_FILL, SEQ_LOCKED})
  else $error("cpd_regs_chk: drain open before FILL");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("cpd_regs_chk: interrupt does not follow status and enable");

  // ---------------------------------------------------------------------------
  // S0 readers
  // ---------------------------------------------------------------------------
  // Readers are units in the datapath reset scope, so a reset may drop a request
  a_arrive_held :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n)
    arrive_req && !arrive_gnt |=> arrive_req && $stable(
      arrive_addr
  ))
  else $error("cpd_regs_chk: arriving S0 request dropped or changed before grant");

  a_emit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n)
    emit_req && !emit_gnt |=> emit_req && $stable(
      emit_addr
  ))
  else $error("cpd_regs_chk: emitted S0 request dropped or changed before grant");

  a_arrive_addr :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_req |-> arrive_addr < S0_WORDS)
  else $error("cpd_regs_chk: arriving S0 address out of range");

  a_emit_addr :
  assert property (@(posedge clk) disable iff (!rst_n) emit_req |-> emit_addr < S0_WORDS)
  else $error("cpd_regs_chk: emitted S0 address out of range");

  a_grant_with_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!arrive_gnt || arrive_req) && (!emit_gnt || emit_req))
  else $error("cpd_regs_chk: S0 grant without request");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(arrive_gnt && emit_gnt))
  else $error("cpd_regs_chk: both S0 readers granted in one cycle");

  a_arrive_latency :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_rsp_valid == $past(arrive_gnt, 2))
  else $error("cpd_regs_chk: arriving S0 response not two clocks after grant");

  a_emit_latency :
  assert property (@(posedge clk) disable iff (!rst_n) emit_rsp_valid == $past(emit_gnt, 2))
  else $error("cpd_regs_chk: emitted S0 response not two clocks after grant");

  // The arriving stream waits at most one clock, for an APB access that goes
  // first. The emitted stream also yields to the arriving one, so its bound is
  // one clock of a run in which the arriving stream is idle.
  a_arrive_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n)
    arrive_req && !arrive_gnt |=> arrive_gnt)
  else $error("cpd_regs_chk: arriving S0 request waited more than one clock");

  a_emit_idle_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n)
    emit_req && !emit_gnt && !arrive_req ##1 !arrive_req |-> emit_gnt)
  else $error("cpd_regs_chk: emitted S0 request refused twice with the arriving stream idle");

  // An APB access to S0 refused once by a reader goes first in the next clock,
  // so PREADY is low for at most S0_MAX_WAIT clocks whatever the readers do.
  always_ff @(posedge clk) begin
    if (!rst_n || !s0_wait) begin
      s0_wait_q <= '0;
    end else if (s0_wait_q != '1) begin
      s0_wait_q <= s0_wait_q + 1'b1;
    end
  end

  a_s0_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) s0_wait |-> s0_wait_q < S0_MAX_WAIT)
  else $error("cpd_regs_chk: APB access to S0 waited more than %0d clocks", S0_MAX_WAIT);

  // ---------------------------------------------------------------------------
  // Read window
  // ---------------------------------------------------------------------------
  a_window_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rdwin_req |=> !rdwin_req)
  else $error("cpd_regs_chk: read-window request longer than one clock");

  a_window_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rdwin_rsp_valid |-> window_wait)
  else $error("cpd_regs_chk: read-window response with no read outstanding");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_s0_collision :
  cover property (@(posedge clk) disable iff (!rst_n) s0_wait && (arrive_req || emit_req));
  c_both_readers :
  cover property (@(posedge clk) disable iff (!rst_n) arrive_req && emit_req);
  c_soft_release :
  cover property (@(posedge clk) disable iff (!rst_n) enable && $rose(dp_rst_n));

  // ---------------------------------------------------------------------------
  // Notches
  // ---------------------------------------------------------------------------
  for (genvar n = 0; n < NUM_NOTCH; n++) begin : g_notch
    a_notch_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg.notch[n].enable |-> cfg.notch[n].start <= cfg.notch[n].stop)
    else $error("cpd_regs_chk: reversed notch %0d enabled towards the units", n);
  end

endmodule
