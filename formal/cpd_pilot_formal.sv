// =============================================================================
// cpd_pilot_formal.sv : proof harness for the S0 reader of a class stream
// =============================================================================

module cpd_pilot_formal
  import cpd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  carrier_t                   kmin,
    input  carrier_t                   kmax,
    input  notch_cfg_t [NUM_NOTCH-1:0] notch,
    input  logic                       table_ready,
    input  logic       [        600:0] rk,
    input  carrier_t                   span_origin,
    input  logic       [         14:0] origin_mod_s0,
    input  logic       [         11:0] origin_mod_kl1,
    input  logic       [          6:0] origin_mod_96,
    input  logic       [          2:0] origin_mod_6,
    input  logic                       req_valid,
    input  logic       [          1:0] req_lmod,
    input  logic                       req_gi128,
    input  logic                       req_rc_enable,
    input  logic                       cls_ready,
    input  logic                       s0_gnt,
    input  logic       [         31:0] s0_rsp_data,
    output logic                       s0_req,
    output logic       [          9:0] s0_addr
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  cpd_class_if cls_bus ();
  cpd_s0_if s0 ();

  logic [1:0] grant_q;

  assign cls_bus.req_valid     = req_valid;
  assign cls_bus.req_lmod      = req_lmod;
  assign cls_bus.req_gi128     = req_gi128;
  assign cls_bus.req_rc_enable = req_rc_enable;
  assign cls_bus.ready         = cls_ready;
  assign s0.gnt                = s0_gnt;
  assign s0.rsp_valid          = grant_q[1];
  assign s0.rsp_data           = s0_rsp_data;

  cpd_pilot_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .kmin          (kmin),
      .kmax          (kmax),
      .notch         (notch),
      .table_ready   (table_ready),
      .rk            (rk),
      .span_origin   (span_origin),
      .origin_mod_s0 (origin_mod_s0),
      .origin_mod_kl1(origin_mod_kl1),
      .origin_mod_96 (origin_mod_96),
      .origin_mod_6  (origin_mod_6),
      .cls_bus       (cls_bus),
      .s0            (s0)
  );

  assign s0_req  = s0.req;
  assign s0_addr = s0.addr;

  // ---------------------------------------------------------------------------
  // History and environment
  // ---------------------------------------------------------------------------

  // The solver starts this flag at zero, which puts the first clock in reset
  logic       started = 1'b0;
  logic       rst_q;
  logic       wait_q;
  logic [9:0] addr_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_q   <= rst_n;
    wait_q  <= s0.req && !s0_gnt;
    addr_q  <= s0.addr;
  end

  // The arbiter answers two clocks after a grant and grants only a request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= {grant_q[0], s0.req && s0_gnt};
    end
  end

  m_start_in_reset :
  assume property (@(posedge clk) started || !rst_n);

  m_grant_with_request :
  assume property (@(posedge clk) !s0_gnt || s0.req);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (@(posedge clk)
    !(started && rst_q && rst_n && wait_q) || (s0.req && s0.addr == addr_q));

  a_words_bound :
  assert property (@(posedge clk)
    !(started && rst_q) || 32'(u_walk.word_count) + 32'(u_walk.in_flight) <= 32'd4);

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  l_in_flight :
  assert property (@(posedge clk)
    !(started && rst_q) || 32'(u_walk.in_flight) == 32'(grant_q[0]) + 32'(grant_q[1]));

  // Words still to be requested, in flight or buffered cover exactly the rest
  // of the span from the current bit on.
  logic [31:0] words_held;
  logic [31:0] words_to_end;

  assign words_held   = 32'(u_walk.words_left) + 32'(u_walk.word_count) + 32'(u_walk.in_flight);
  assign words_to_end = ((32'(u_walk.bit_ptr) + SPAN_CELLS - 32'(u_walk.span) - 1) >> 5) + 1;

  l_idle_words :
  assert property (@(posedge clk)
    !(started && rst_q && !(u_walk.busy && u_walk.rc_enable)) || words_held == '0);

  l_busy_words :
  assert property (@(posedge clk)
    !(started && rst_q && u_walk.busy && u_walk.rc_enable)
      || (u_walk.span <= span_t'(SPAN_CELLS - 1) && words_held == words_to_end));

endmodule
