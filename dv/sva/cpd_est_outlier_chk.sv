// =============================================================================
// cpd_est_outlier_chk.sv : outlier output queue invariants
// =============================================================================

module cpd_est_outlier_chk
  import cpd_est_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned QUEUE_PTR_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    symbol_start,
    input logic [FCLASS_SEL_W-1:0] fclass,
    input logic                    in_valid,
    input logic                    push,
    input logic [ QUEUE_PTR_W-1:0] write_slot,
    input logic [ QUEUE_PTR_W-1:0] read_slot,
    input logic [ QUEUE_DEPTH-1:0] pending,
    input logic [   QUEUE_PTR_W:0] queue_wr,
    input logic [   QUEUE_PTR_W:0] queue_rd,
    input logic                    out_valid,
    input logic                    eligible,
    input logic                    stands_out,
    input logic                    fixed,
    input logic                    forced,
    input logic                    outlier,
    input logic                    write_back,
    input logic                    rows_busy
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic [QUEUE_PTR_W:0] used;

  assign used = queue_wr - queue_rd;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      push && !out_valid |-> used < (QUEUE_PTR_W + 1)'(QUEUE_DEPTH))
  else $error("cpd_est_outlier_chk: entry pushed into a full queue");

  a_used :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      used <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH - 1))
  else $error("cpd_est_outlier_chk: %0d entries queued", used);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      push |-> !pending[write_slot])
  else $error("cpd_est_outlier_chk: slot %0d overwritten while its outlier waits", write_slot);

  // ---------------------------------------------------------------------------
  // Replacement
  // ---------------------------------------------------------------------------
  a_valid_only_resolved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> !pending[read_slot])
  else $error("cpd_est_outlier_chk: replaced entry left before its fill");

  // Every segment ends in virtual points, so no entry waits past its symbol
  a_empty_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) symbol_start |-> queue_wr == queue_rd)
  else $error("cpd_est_outlier_chk: %0d entries left at the symbol start", used);

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------
  // The coefficient registers follow the class one clock late
  // The shortened rows are rotated to the class before the first entry
  a_rows_formed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |-> !rows_busy)
  else $error("cpd_est_outlier_chk: entry taken while the shortened rows are formed");

  a_class_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |-> $stable(fclass))
  else $error("cpd_est_outlier_chk: entry taken in the clock after a class change");

  // ---------------------------------------------------------------------------
  // Stand-out mark
  // ---------------------------------------------------------------------------
  a_mark_eligible :
  assert property (@(posedge clk) disable iff (!rst_n || symbol_start)
      push && stands_out |-> eligible)
  else $error("cpd_est_outlier_chk: mark on an entry the rule does not judge");

  // Screened, held and continual pilots of the Dx grid are replaced whatever
  // their error
  a_outlier_stands_out :
  assert property (@(posedge clk) disable iff (!rst_n || symbol_start)
      push && outlier |-> stands_out || fixed)
  else $error("cpd_est_outlier_chk: pilot replaced without meeting the first bound");

  a_fixed_replaced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      push && fixed |-> outlier)
  else $error("cpd_est_outlier_chk: entry fixed for replacement but not replaced");

  // The writer spaces the entries after a fixed one, so the write-back finds
  // the replaced entry in its slot and no entry arrives with it
  a_write_back_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      write_back |-> !in_valid && !$past(in_valid, 1) && !$past(in_valid, 2) &&
                     !$past(in_valid, 3) && !$past(in_valid, 4) && !$past(in_valid, 5))
  else $error("cpd_est_outlier_chk: entry arrived while a replacement was written back");

  a_forced_replaced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || symbol_start)
      push && forced |-> outlier)
  else $error("cpd_est_outlier_chk: held pilot forced but not replaced");

endmodule
