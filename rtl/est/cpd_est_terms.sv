// =============================================================================
// cpd_est_terms.sv : hold terms of the last 16 framed symbols
// =============================================================================

module cpd_est_terms
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            term_valid,
    input seq_t                            term_seq,
    input logic                            term_held,
    input carrier_t                        term_carrier,
    input logic signed [DC_DISTANCE_W-1:0] term_distance,
    input logic        [    DC_TURN_W-1:0] term_turn_64,
    input logic        [    DC_TURN_W-1:0] term_turn_32,

    input seq_t lookup_seq,

    output logic                            held,
    output carrier_t                        carrier,
    output logic        [   TERM_REM_W-1:0] remainder,
    output logic signed [DC_DISTANCE_W-1:0] distance,
    output logic        [    DC_TURN_W-1:0] turn_64,
    output logic        [    DC_TURN_W-1:0] turn_32
);

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned LOW_W = 5;

  typedef struct packed {
    seq_t                            seq;
    logic                            held;
    carrier_t                        carrier;
    logic [TERM_REM_W-1:0]           remainder;
    logic signed [DC_DISTANCE_W-1:0] distance;
    logic [DC_TURN_W-1:0]            turn_64;
    logic [DC_TURN_W-1:0]            turn_32;
  } entry_t;

  function automatic logic [1:0] modulo3(input carrier_t number);
    logic [1:0] residue;
    logic [2:0] step;
    residue = 2'd0;
    for (int bit_index = CARRIER_W - 1; bit_index >= 0; bit_index--) begin
      step = {residue, number[bit_index]};
      unique case (step)
        3'b000:  residue = 2'd0;
        3'b001:  residue = 2'd1;
        3'b010:  residue = 2'd2;
        3'b011:  residue = 2'd0;
        3'b100:  residue = 2'd1;
        3'b101:  residue = 2'd2;
        default: residue = 2'd0;
      endcase
    end
    return residue;
  endfunction

  // ---------------------------------------------------------------------------
  // Arriving terms
  // ---------------------------------------------------------------------------
  logic   staged_valid;
  entry_t staged;
  entry_t write_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else begin
      staged_valid <= term_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid) begin
      staged.seq       <= term_seq;
      staged.held      <= term_held;
      staged.carrier   <= term_carrier;
      staged.remainder <= '0;
      staged.distance  <= term_distance;
      staged.turn_64   <= term_turn_64;
      staged.turn_32   <= term_turn_32;
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier modulo 96 from its residues modulo 32 and 3
  // ---------------------------------------------------------------------------
  // With r = k mod 32, k mod 96 = r + 32 t, where t = (2 (k mod 3) + r) mod 3.
  logic [LOW_W-1:0] low;
  logic [      1:0] thirds;
  logic [      1:0] low_thirds;
  logic [      2:0] lift_sum;
  logic [      1:0] lift;

  assign low = staged.carrier[LOW_W-1:0];
  assign thirds = modulo3(staged.carrier);
  assign low_thirds = modulo3(CARRIER_W'(low));
  assign lift_sum = {thirds, 1'b0} + {1'b0, low_thirds};
  assign lift       = (lift_sum >= 3'd6) ? 2'(lift_sum - 3'd6) :
                      (lift_sum >= 3'd3) ? 2'(lift_sum - 3'd3) : lift_sum[1:0];

  always_comb begin
    write_entry           = staged;
    write_entry.remainder = {lift, low};
  end

  // ---------------------------------------------------------------------------
  // Table by sequence number modulo 16
  // ---------------------------------------------------------------------------
  logic   [ENTRIES-1:0] written;
  entry_t               table_entry[ENTRIES];
  entry_t               read_entry;
  logic                 read_match;

  for (genvar n = 0; n < ENTRIES; n++) begin : g_entry
    logic write;

    assign write = staged_valid && staged.seq[INDEX_W-1:0] == INDEX_W'(n);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written[n] <= 1'b0;
      end else if (write) begin
        written[n] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        table_entry[n] <= write_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, registered
  // ---------------------------------------------------------------------------
  assign read_entry = table_entry[lookup_seq[INDEX_W-1:0]];
  assign read_match = written[lookup_seq[INDEX_W-1:0]] && read_entry.seq == lookup_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= read_match && read_entry.held;
    end
  end

  always_ff @(posedge clk) begin
    carrier   <= read_entry.carrier;
    remainder <= read_entry.remainder;
    distance  <= read_entry.distance;
    turn_64   <= read_entry.turn_64;
    turn_32   <= read_entry.turn_32;
  end

endmodule
