// =============================================================================
// cpd_apb_chk.sv : APB4 slave protocol checker
// =============================================================================

module cpd_apb_chk #(
    parameter int unsigned ADDR_W   = 16,
    parameter int unsigned DATA_W   = 32,
    parameter int unsigned MAX_WAIT = 0    // wait states allowed, 0 for no bound
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  ADDR_W-1:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [         2:0] pprot,
    input logic [  DATA_W-1:0] prdata,
    input logic                pready,
    input logic                pslverr
);

  localparam int unsigned WAIT_W = 16;

  logic              setup;
  logic              access;
  logic              done;
  logic [WAIT_W-1:0] wait_count_q;

  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign done   = access && pready;

  // ---------------------------------------------------------------------------
  // Requester
  // ---------------------------------------------------------------------------
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(setup))
  else $error("cpd_apb_chk: PENABLE without a setup cycle");

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("cpd_apb_chk: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("cpd_apb_chk: setup cycle not followed by an access cycle");

  a_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access)
  else $error("cpd_apb_chk: transfer abandoned before PREADY");

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n) (setup || (access && !pready)) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ) && $stable(
      pstrb
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("cpd_apb_chk: address or control changed during a transfer");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !penable)
  else $error("cpd_apb_chk: PENABLE held after the transfer ended");

  a_read_strobe_zero :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0)
  else $error("cpd_apb_chk: PSTRB set on a read");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}))
  else $error("cpd_apb_chk: PSEL or PENABLE unknown");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {paddr, pwrite, pstrb, pprot}
  ))
  else $error("cpd_apb_chk: address or control unknown while selected");

  // ---------------------------------------------------------------------------
  // Completer
  // ---------------------------------------------------------------------------
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> done)
  else $error("cpd_apb_chk: PSLVERR outside the last access cycle");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown({pready, pslverr}))
  else $error("cpd_apb_chk: PREADY or PSLVERR unknown in an access cycle");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) done && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else $error("cpd_apb_chk: PRDATA unknown on a completed read");

  // Wait states of the current access
  always_ff @(posedge clk) begin
    if (!rst_n || !access || pready) begin
      wait_count_q <= '0;
    end else if (wait_count_q != '1) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  if (MAX_WAIT > 0) begin : g_wait_bound
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |-> wait_count_q < WAIT_W'(MAX_WAIT))
    else $error("cpd_apb_chk: more than %0d wait states", MAX_WAIT);
  end

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) done && !pwrite);
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) done && pwrite);
  c_wait :
  cover property (@(posedge clk) disable iff (!rst_n) access && !pready);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) done ##1 setup);

endmodule
