// =============================================================================
// cpd_est_line.sv : look-ahead line of span cells in two RAM banks
// =============================================================================

module cpd_est_line
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    // write side, never refused while space is asserted
    input  logic  push,
    input  line_t push_data,
    output logic  space,
    // read side
    output logic  head_valid,
    output line_t head,
    input  logic  pop
);

  localparam int unsigned WIDTH = $bits(line_t);
  localparam int unsigned BANK_WORDS = LINE_DEPTH / 2;
  localparam int unsigned BANK_A_W = $clog2(BANK_WORDS);
  localparam int unsigned PTR_W = $clog2(LINE_DEPTH);
  localparam int unsigned SLACK = 4;

  logic  [       PTR_W-1:0] write_ptr;
  logic  [       PTR_W-1:0] read_ptr;
  logic  [LINE_COUNT_W-1:0] stored;
  logic                     read_issue;
  logic                     read_pending;
  logic                     read_bank_q;
  logic  [             1:0] queue_count;
  logic  [LINE_COUNT_W-1:0] count;
  logic                     queue_push;

  // ---------------------------------------------------------------------------
  // Bank arbitration
  // ---------------------------------------------------------------------------
  // A write always wins its bank, so the writer never waits. Once the two
  // pointers have opposite parity, both sides stream at one cell per clock.
  logic  [             1:0] bank_en;
  logic  [             1:0] bank_we;
  logic  [    BANK_A_W-1:0] bank_addr    [2];
  line_t                    bank_rdata   [2];

  assign read_issue = (stored != '0) &&
                      (3'(queue_count) + 3'(read_pending) < 3'd2 + 3'(pop)) &&
                      !(push && (write_ptr[0] == read_ptr[0]));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_en[b]   = (push && write_ptr[0] == 1'(b)) || (read_issue && read_ptr[0] == 1'(b));
    assign bank_we[b]   = push && write_ptr[0] == 1'(b);
    assign bank_addr[b] = bank_we[b] ? write_ptr[PTR_W-1:1] : read_ptr[PTR_W-1:1];

    cpd_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(push_data),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      stored       <= '0;
      read_pending <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr    <= read_ptr + 1'b1;
        read_bank_q <= read_ptr[0];
      end
      read_pending <= read_issue;
      stored       <= stored + LINE_COUNT_W'(push) - LINE_COUNT_W'(read_issue);
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  assign queue_push = read_pending;

  cpd_est_fifo #(
      .DEPTH(2),
      .WIDTH(WIDTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(bank_rdata[read_bank_q]),
      .pop      (pop),
      .pop_data (head),
      .count    (queue_count)
  );

  assign head_valid = (queue_count != '0);
  assign count      = stored + LINE_COUNT_W'(queue_count) + LINE_COUNT_W'(read_pending);
  assign space      = (count < LINE_COUNT_W'(LINE_DEPTH - SLACK));

endmodule
