// =============================================================================
// cpd_est_terms_chk.sv : hold-term table and queue of arrived symbols
// =============================================================================

module cpd_est_terms_chk
  import cpd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       arrive,
    input logic       arrive_match,
    input seq_t       arrive_seq,
    input logic       arrive_found,
    input seq_t       found_seq,
    input logic       term_valid,
    input seq_t       term_seq,
    input logic       start,
    input seq_t       start_seq,
    input logic [2:0] count,
    input seq_t       head_seq,
    // zone near 0 Hz of a written entry, against the carrier arithmetic
    input carrier_t   carrier_low,
    input logic       zone_pilot,
    input logic       zone_pilot_24,
    input span_t      zone_pilot_span,
    input carrier_t   first_carrier
);

  localparam logic [2:0] QUEUE = 3'd4;

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arrive && !start |-> count < QUEUE)
  else $error("hold-term queue overflow at data symbol %0d", arrive_seq);

  // Every data symbol that starts arrived before, in the same order
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    start |-> count != '0 && head_seq == start_seq)
  else $error("data symbol %0d starts without its queued terms", start_seq);

  // The front end writes the entry at the symbol's next boundary, before the
  // FFT drains it, and keeps it for 16 boundaries. Only a symbol whose next
  // boundary never comes, because the input ends, arrives before its entry, so
  // an entry found must not be newer than the symbol and none may come later.
  seq_t found_age;
  logic missing;
  seq_t missing_seq;

  assign found_age = arrive_seq - found_seq;

  always @(posedge clk) begin
    if (!rst_n) begin
      missing <= 1'b0;
    end else if (arrive && !arrive_match) begin
      missing     <= 1'b1;
      missing_seq <= arrive_seq;
    end
  end

  a_terms_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arrive && arrive_found && !arrive_match |-> found_age[$bits(seq_t)-1] == 1'b0)
  else $error("data symbol %0d found the hold terms of the later symbol %0d", arrive_seq,
              found_seq);

  a_terms_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    term_valid && missing |-> term_seq != missing_seq)
  else $error("the hold terms of data symbol %0d came after its arrival", term_seq);

  // ---------------------------------------------------------------------------
  // Zone carrier: the one grid carrier of k_lo - 2 to k_lo + 3, if any
  // ---------------------------------------------------------------------------
  function automatic int grid_step(input carrier_t low);
    return (12 - int'(low % 12)) % 12;
  endfunction

  carrier_t zone_low;
  carrier_t pilot_carrier;

  assign zone_low      = carrier_low - carrier_t'(2);
  assign pilot_carrier = first_carrier + carrier_t'(zone_pilot_span);

  a_zone_pilot_found :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    term_valid && zone_pilot |-> pilot_carrier % 12 == 0 &&
        carrier_t'(pilot_carrier - zone_low) < carrier_t'(6) &&
        zone_pilot_24 == (pilot_carrier % 24 == 0))
  else $error("zone carrier %0d of k_lo %0d is not the grid carrier of the zone", pilot_carrier,
              carrier_low);

  a_zone_pilot_missed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    term_valid && !zone_pilot && carrier_t'(zone_low + carrier_t'(grid_step(zone_low))
        - first_carrier) < carrier_t'(SPAN_CELLS) |-> grid_step(zone_low) >= 6)
  else $error("zone of k_lo %0d holds grid carrier %0d that was not taken", carrier_low,
              zone_low + carrier_t'(grid_step(zone_low)));

endmodule
