// =============================================================================
// cpd_regs_formal.sv : proof harness for the S0 arbiter
// =============================================================================

module cpd_regs_formal
  import cpd_pkg::*;
  import cpd_regs_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  dp_rst_n,
    input  logic                  arrive_req,
    input  logic [           9:0] arrive_addr,
    input  logic                  emit_req,
    input  logic [           9:0] emit_addr,
    input  logic                  apb_req,
    input  logic                  apb_write,
    input  logic [S0_INDEX_W-1:0] apb_word,
    input  logic [    WORD_W-1:0] apb_wdata,
    input  logic [           3:0] apb_strb,
    output logic                  arrive_gnt,
    output logic                  emit_gnt,
    output logic                  arrive_rsp_valid,
    output logic                  emit_rsp_valid,
    output logic                  apb_done
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_MAX_WAIT = 5;
  localparam int unsigned WAIT_W = 4;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  cpd_s0_if s0_arrive ();
  cpd_s0_if s0_emit ();

  logic [WORD_W-1:0] apb_rdata;

  assign s0_arrive.req  = arrive_req;
  assign s0_arrive.addr = arrive_addr;
  assign s0_emit.req    = emit_req;
  assign s0_emit.addr   = emit_addr;

  cpd_regs_s0 u_s0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s0_arrive(s0_arrive),
      .s0_emit  (s0_emit),
      .apb_req  (apb_req),
      .apb_write(apb_write),
      .apb_word (apb_word),
      .apb_wdata(apb_wdata),
      .apb_strb (apb_strb),
      .apb_done (apb_done),
      .apb_rdata(apb_rdata)
  );

  assign arrive_gnt       = s0_arrive.gnt;
  assign emit_gnt         = s0_emit.gnt;
  assign arrive_rsp_valid = s0_arrive.rsp_valid;
  assign emit_rsp_valid   = s0_emit.rsp_valid;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------

  // The solver starts this flag at zero, which puts the first clock in reset.
  logic                  started = 1'b0;
  logic                  rst_q;
  logic                  live_q;
  logic                  arrive_wait_q;
  logic                  emit_wait_q;
  logic [           9:0] arrive_addr_q;
  logic [           9:0] emit_addr_q;
  logic                  apb_pending_q;
  logic                  apb_write_q;
  logic [S0_INDEX_W-1:0] apb_word_q;
  logic [    WORD_W-1:0] apb_wdata_q;
  logic [           3:0] apb_strb_q;
  logic                  apb_done_q;
  logic [           1:0] arrive_gnt_q;
  logic [           1:0] emit_gnt_q;

  always_ff @(posedge clk) begin
    started       <= 1'b1;
    rst_q         <= rst_n;
    live_q        <= rst_n && dp_rst_n;
    arrive_wait_q <= arrive_req && !arrive_gnt;
    emit_wait_q   <= emit_req && !emit_gnt;
    arrive_addr_q <= arrive_addr;
    emit_addr_q   <= emit_addr;
    apb_pending_q <= apb_req && !apb_done;
    apb_write_q   <= apb_write;
    apb_word_q    <= apb_word;
    apb_wdata_q   <= apb_wdata;
    apb_strb_q    <= apb_strb;
    apb_done_q    <= apb_done;
    arrive_gnt_q  <= {arrive_gnt_q[0], arrive_gnt};
    emit_gnt_q    <= {emit_gnt_q[0], emit_gnt};
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  m_start_in_reset :
  assume property (@(posedge clk) started || !rst_n);

  // Readers sit in the datapath reset scope, which may drop a request
  m_arrive_held :
  assume property (@(posedge clk)
    !(started && live_q && rst_n && dp_rst_n && arrive_wait_q)
      || (arrive_req && arrive_addr == arrive_addr_q));

  m_emit_held :
  assume property (@(posedge clk)
    !(started && live_q && rst_n && dp_rst_n && emit_wait_q) || (emit_req && emit_addr == emit_addr_q));

  m_apb_held :
  assume property (@(posedge clk)
    !(started && rst_q && rst_n && apb_pending_q) || (apb_req && apb_write == apb_write_q
      && apb_word == apb_word_q && apb_wdata == apb_wdata_q && apb_strb == apb_strb_q));

  m_apb_gap :
  assume property (@(posedge clk) !(started && apb_done_q) || !apb_req);

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  a_grant_with_request :
  assert property (@(posedge clk) (!arrive_gnt || arrive_req) && (!emit_gnt || emit_req));

  a_one_grant :
  assert property (@(posedge clk) !(arrive_gnt && emit_gnt));

  a_arrive_latency :
  assert property (@(posedge clk)
    !(started && rst_q && rst_n) || arrive_rsp_valid == arrive_gnt_q[1]);

  a_emit_latency :
  assert property (@(posedge clk) !(started && rst_q && rst_n) || emit_rsp_valid == emit_gnt_q[1]);

  // ---------------------------------------------------------------------------
  // Wait bounds
  // ---------------------------------------------------------------------------

  // The emitted stream yields to the arriving one by design, so its bound
  // counts only the clocks of its wait in a run with the arriving stream idle.
  logic [WAIT_W-1:0] arrive_wait;
  logic [WAIT_W-1:0] emit_idle_wait;
  logic [WAIT_W-1:0] apb_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !dp_rst_n || !arrive_req || arrive_gnt) begin
      arrive_wait <= '0;
    end else if (arrive_wait != '1) begin
      arrive_wait <= arrive_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !dp_rst_n || !emit_req || emit_gnt || arrive_req) begin
      emit_idle_wait <= '0;
    end else if (emit_idle_wait != '1) begin
      emit_idle_wait <= emit_idle_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !apb_req || apb_done) begin
      apb_wait <= '0;
    end else if (apb_wait != '1) begin
      apb_wait <= apb_wait + 1'b1;
    end
  end

  a_arrive_wait :
  assert property (@(posedge clk)
    !(started && rst_n && dp_rst_n && arrive_req) || arrive_wait <= WAIT_W'(1));

  a_emit_idle_wait :
  assert property (@(posedge clk)
    !(started && rst_n && dp_rst_n && emit_req) || emit_idle_wait <= WAIT_W'(1));

  a_apb_wait :
  assert property (@(posedge clk)
    !(started && rst_n && apb_req) || apb_wait < WAIT_W'(APB_MAX_WAIT));

endmodule
