// =============================================================================
// cpd_est.sv : channel estimator, symbol timeline and core
// =============================================================================

module cpd_est
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          cpd_cfg_if.est   cfg_bus,
          cpd_cell_if.snk  cells,
          cpd_class_if.est arrive,
          cpd_class_if.est emit,
          cpd_est_if.src   out,
          cpd_cir_if.est   cir
);

  typedef enum logic [1:0] {
    PASS_IDLE    = 2'd0,
    PASS_REQUEST = 2'd1,
    PASS_RUN     = 2'd2
  } pass_state_e;

  cpd_est2d_if held ();

  // ---------------------------------------------------------------------------
  // Symbol timeline, frequency-only pass
  // ---------------------------------------------------------------------------
  pass_state_e pass_state;
  logic        pass_preamble;
  logic        take;
  logic        flush_event;

  assign take = held.valid && held.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_state    <= PASS_IDLE;
      pass_preamble <= 1'b0;
    end else begin
      unique case (pass_state)
        PASS_IDLE: begin
          if (cells.valid && cells.first) begin
            pass_state    <= cells.desc.preamble ? PASS_RUN : PASS_REQUEST;
            pass_preamble <= cells.desc.preamble;
          end
        end
        PASS_REQUEST: begin
          if (arrive.req_ready) begin
            pass_state <= PASS_RUN;
          end
        end
        default: begin
          if (take && held.last) begin
            pass_state <= PASS_IDLE;
          end
        end
      endcase
    end
  end

  assign arrive.req_valid = rst_n && (pass_state == PASS_REQUEST);
  assign arrive.req_lmod = cells.desc.lidx[1:0];
  assign arrive.req_gi128 = cells.desc.gi128;
  assign arrive.req_rc_enable = cells.desc.rc_enable;
  assign arrive.ready = take && (pass_state == PASS_RUN) && !pass_preamble;

  // Cells outside a symbol pass on and are dropped by the core
  assign held.valid = (pass_state == PASS_IDLE) ? cells.valid && !cells.first :
                      (pass_state == PASS_RUN) && cells.valid && (pass_preamble || arrive.valid);
  assign held.i = cells.i;
  assign held.q = cells.q;
  assign held.span = cells.span;
  assign held.first = cells.first;
  assign held.last = cells.last;
  assign held.desc = cells.desc;
  assign held.cls = pass_preamble ? CLS_DATA : arrive.cls;
  assign held.sign = !pass_preamble && arrive.sign;
  assign held.two_d = 1'b0;
  assign held.pilot_valid = 1'b0;
  assign held.pilot_i = '0;
  assign held.pilot_q = '0;
  assign cells.ready = held.ready && (pass_state != PASS_REQUEST);

  assign flush_event = take && held.first && (pass_state == PASS_RUN) && held.desc.flush;

  assign emit.req_valid = 1'b0;
  assign emit.req_lmod = '0;
  assign emit.req_gi128 = 1'b0;
  assign emit.req_rc_enable = 1'b0;
  assign emit.ready = 1'b0;

  // ---------------------------------------------------------------------------
  // Estimator core
  // ---------------------------------------------------------------------------
  cpd_est_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus),
      .held       (held),
      .flush_event(flush_event),
      .out        (out),
      .cir        (cir)
  );

endmodule
