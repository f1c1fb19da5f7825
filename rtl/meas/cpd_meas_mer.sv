// =============================================================================
// cpd_meas_mer.sv : MER accumulation, group MER and ingress flags
// =============================================================================

module cpd_meas_mer
  import cpd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic        [ 6:0] group_size,
    input  logic        [ 3:0] qam_log2,
    input  logic        [ 2:0] average_log2,
    input  logic        [ 7:0] ingress_threshold,
    // monitored cells
    input  logic               cell_take,
    input  logic               cell_first,
    input  logic               cell_preamble,
    input  cell_class_e        cell_class,
    input  logic               cell_erased,
    input  span_t              cell_span,
    input  out_sample_t        cell_i,
    input  out_sample_t        cell_q,
    // window reads, which hold the evaluation for the clock
    input  logic               mer_read,
    input  logic               ingress_read,
    input  logic        [11:0] read_addr,
    output logic        [31:0] mer_rdata,
    output logic        [31:0] ingress_rdata,
    output logic        [11:0] group_count,
    output logic               ingress_ready,
    // results
    output logic        [15:0] periods,
    output logic        [11:0] ingress_count,
    output logic               mer_event,
    output logic               ingress_event,
    output logic               evaluating,
    output logic               accumulating
);

  localparam int unsigned ACC_WORDS = SPAN_CELLS / 2;
  localparam int unsigned ACC_ADDR_W = $clog2(ACC_WORDS);
  localparam int unsigned SUM_W = 32;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LANES = 4;
  localparam int unsigned ENERGY_W = 25;
  localparam int unsigned GROUP_SUM_W = 39;
  localparam int unsigned GROUP_COUNT_W = 14;
  localparam int unsigned MER_WORDS = 4096;
  localparam int unsigned FLAG_WORDS = 128;
  localparam int unsigned INDEX_W = 12;
  localparam int unsigned WINDOW_CARRIERS = KL1;
  localparam int unsigned FIRST_WORD = SPAN_MARGIN / 2;
  localparam int unsigned SKIP_SYMBOLS = 3;
  localparam int unsigned DRAIN_CLOCKS = 10;
  localparam logic [6:0] MAX_GROUP = 7'd64;

  typedef logic [INDEX_W-1:0] carrier_index_t;

  // Lanes of an accumulator word: data sums of the even and odd carrier, then the
  // sums over data and pilot cells of the even and odd carrier
  typedef logic [LANES-1:0][SUM_W-1:0] lane_sums_t;
  typedef logic [LANES-1:0][COUNT_W-1:0] lane_counts_t;

  typedef enum logic [1:0] {
    PERIOD_WAIT = 2'd0,
    PERIOD_RUN  = 2'd1,
    PERIOD_SKIP = 2'd2
  } period_e;

  typedef enum logic [2:0] {
    EVAL_IDLE   = 3'd0,
    EVAL_GROUPS = 3'd1,
    EVAL_DRAIN  = 3'd2,
    EVAL_FLAGS  = 3'd3,
    EVAL_FINISH = 3'd4
  } eval_e;

  typedef struct packed {
    span_t span;
    logic  data;
    logic  pilot;
    logic  measured;
    logic  first;
    logic  period_end;
  } cell_tag_t;

  typedef struct packed {
    logic [ACC_ADDR_W-1:0] word;
    logic [ENERGY_W-1:0]   energy_even;
    logic                  data_even;
    logic                  pilot_even;
    logic [ENERGY_W-1:0]   energy_odd;
    logic                  data_odd;
    logic                  pilot_odd;
    logic                  first;
    logic                  period_end;
  } pair_t;

  typedef struct packed {
    logic                     flags;       // carrier pass, else group pass
    carrier_index_t           index;       // group or carrier
    logic [GROUP_COUNT_W-1:0] count;
    logic [31:0]              group_word;
  } ratio_tag_t;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  logic [ 6:0] group_carriers;
  logic [ 2:0] order;
  logic [ 7:0] period_symbols;
  logic [12:0] threshold;

  assign group_carriers = (group_size == '0 || group_size > MAX_GROUP) ? MAX_GROUP : group_size;
  assign order = (qam_log2 < 4'd4) ? 3'd2 : (qam_log2 > 4'd12) ? 3'd6 : 3'(qam_log2 >> 1);
  assign period_symbols = 8'd1 << average_log2;
  assign threshold = 13'(ingress_threshold) * 13'd25;

  // ---------------------------------------------------------------------------
  // Period control
  // ---------------------------------------------------------------------------
  period_e       period_q;
  logic    [7:0] symbols_q;
  logic    [1:0] skip_q;
  logic          measured_q;
  logic          first_symbol_q;
  logic          last_symbol_q;
  logic          measured;
  logic          first_symbol;
  logic          last_symbol;
  logic    [7:0] symbols_done;

  assign symbols_done = (period_q == PERIOD_WAIT) ? 8'd0 : symbols_q;

  always_comb begin
    measured     = measured_q;
    first_symbol = first_symbol_q;
    last_symbol  = last_symbol_q;
    if (cell_first) begin
      measured     = (period_q != PERIOD_SKIP) && !cell_preamble;
      first_symbol = (period_q == PERIOD_WAIT);
      last_symbol  = (symbols_done == period_symbols - 8'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q       <= PERIOD_WAIT;
      symbols_q      <= '0;
      skip_q         <= '0;
      measured_q     <= 1'b0;
      first_symbol_q <= 1'b0;
      last_symbol_q  <= 1'b0;
    end else if (cell_take && cell_first) begin
      measured_q     <= measured;
      first_symbol_q <= first_symbol;
      last_symbol_q  <= last_symbol;
      if (period_q == PERIOD_SKIP) begin
        skip_q <= skip_q - 2'd1;
        if (skip_q == 2'd1) begin
          period_q <= PERIOD_WAIT;
        end
      end else if (measured) begin
        if (last_symbol) begin
          period_q <= PERIOD_SKIP;
          skip_q   <= 2'(SKIP_SYMBOLS);
        end else begin
          period_q  <= PERIOD_RUN;
          symbols_q <= symbols_done + 8'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell error
  // ---------------------------------------------------------------------------
  cell_tag_t                in_tag;
  cell_tag_t                out_tag;
  logic                     error_valid;
  logic      [ENERGY_W-1:0] error_energy;
  logic      [ENERGY_W-1:0] energy;

  assign in_tag = '{
          span: cell_span,
          data: measured && (cell_class == CLS_DATA) && !cell_erased,
          pilot: measured && (cell_class inside {CLS_CP, CLS_SP, CLS_EDGE}),
          measured: measured,
          first: first_symbol,
          period_end: measured && last_symbol && (cell_span == span_t'(SPAN_CELLS - 1))
      };

  cpd_meas_error #(
      .TAG_W($bits(cell_tag_t))
  ) u_error (
      .clk       (clk),
      .rst_n     (rst_n),
      .order     (order),
      .in_valid  (cell_take),
      .in_pilot  (in_tag.pilot),
      .in_i      (cell_i),
      .in_q      (cell_q),
      .in_tag    (in_tag),
      .out_valid (error_valid),
      .out_energy(error_energy),
      .out_tag   (out_tag)
  );

  assign energy = (out_tag.data || out_tag.pilot) ? error_energy : '0;

  // ---------------------------------------------------------------------------
  // Carrier pairs
  // ---------------------------------------------------------------------------
  logic  [ENERGY_W-1:0] even_energy_q;
  logic                 even_data_q;
  logic                 even_pilot_q;
  logic                 pair_new;
  logic                 pending_q;
  pair_t                pending_pair_q;

  assign pair_new = error_valid && out_tag.measured && out_tag.span[0];

  always_ff @(posedge clk) begin
    if (error_valid && out_tag.measured && !out_tag.span[0]) begin
      even_energy_q <= energy;
      even_data_q   <= out_tag.data;
      even_pilot_q  <= out_tag.pilot;
    end
    if (pair_new) begin
      pending_pair_q <= '{
          word: ACC_ADDR_W'(out_tag.span >> 1),
          energy_even: even_energy_q,
          data_even: even_data_q,
          pilot_even: even_pilot_q,
          energy_odd: energy,
          data_odd: out_tag.data,
          pilot_odd: out_tag.pilot,
          first: out_tag.first,
          period_end: out_tag.period_end
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write, reads in even slots and writes in odd slots
  // ---------------------------------------------------------------------------
  logic                                        slot_q;
  logic                                        issue;
  logic                                        read_valid_q;
  pair_t                                       read_pair_q;
  logic                                        add_valid_q;
  pair_t                                       add_pair_q;
  lane_sums_t                                  add_sum_q;
  lane_counts_t                                add_count_q;
  logic         [     LANES-1:0][ENERGY_W-1:0] lane_energy;
  logic         [     LANES-1:0]               lane_cell;
  logic                                        write_valid_q;
  logic                                        write_end_q;
  logic         [ACC_ADDR_W-1:0]               write_word_q;
  lane_sums_t                                  write_sum_q;
  lane_counts_t                                write_count_q;
  lane_sums_t                                  acc_sum_rdata;
  lane_counts_t                                acc_count_rdata;

  assign issue = pending_q && !slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q        <= 1'b0;
      pending_q     <= 1'b0;
      read_valid_q  <= 1'b0;
      add_valid_q   <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      slot_q        <= !slot_q;
      pending_q     <= pair_new || (pending_q && !issue);
      read_valid_q  <= issue;
      add_valid_q   <= read_valid_q;
      write_valid_q <= add_valid_q;
    end
  end

  // energy is already zero for a cell that is neither data nor pilot
  assign lane_energy = {
    add_pair_q.energy_odd,
    add_pair_q.energy_even,
    add_pair_q.data_odd ? add_pair_q.energy_odd : ENERGY_W'(0),
    add_pair_q.data_even ? add_pair_q.energy_even : ENERGY_W'(0)
  };
  assign lane_cell = {
    add_pair_q.data_odd || add_pair_q.pilot_odd,
    add_pair_q.data_even || add_pair_q.pilot_even,
    add_pair_q.data_odd,
    add_pair_q.data_even
  };

  always_ff @(posedge clk) begin
    if (issue) begin
      read_pair_q <= pending_pair_q;
    end
    if (read_valid_q) begin
      add_pair_q  <= read_pair_q;
      add_sum_q   <= acc_sum_rdata;
      add_count_q <= acc_count_rdata;
    end
    if (add_valid_q) begin
      write_word_q <= add_pair_q.word;
      write_end_q  <= add_pair_q.period_end;
      for (int lane = 0; lane < LANES; lane++) begin
        if (add_pair_q.first) begin
          write_sum_q[lane]   <= SUM_W'(lane_energy[lane]);
          write_count_q[lane] <= COUNT_W'(lane_cell[lane]);
        end else begin
          write_sum_q[lane]   <= add_sum_q[lane] + SUM_W'(lane_energy[lane]);
          write_count_q[lane] <= add_count_q[lane] + COUNT_W'(lane_cell[lane]);
        end
      end
    end
  end

  assign accumulating = pending_q || read_valid_q || add_valid_q || write_valid_q;

  // ---------------------------------------------------------------------------
  // Evaluation control
  // ---------------------------------------------------------------------------
  eval_e                eval_q;
  logic                 go;
  logic                 scan;
  carrier_index_t       carrier_q;
  logic           [6:0] position_q;
  carrier_index_t       group_q;
  carrier_index_t       groups_next_q;
  logic           [3:0] drain_q;
  logic                 carrier_last;
  logic                 group_last;
  logic                 eval_read;
  logic                 flag_group_read;
  logic                 finish;

  assign go = !(mer_read || ingress_read);
  assign scan = (eval_q == EVAL_GROUPS) || (eval_q == EVAL_FLAGS);
  assign carrier_last = (carrier_q == carrier_index_t'(WINDOW_CARRIERS - 1));
  assign group_last = (position_q == group_carriers - 7'd1) || carrier_last;
  assign eval_read = go && scan && !carrier_q[0];
  assign flag_group_read = go && (eval_q == EVAL_FLAGS) && (position_q == '0);
  assign finish = go && (eval_q == EVAL_FINISH) && (drain_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_q        <= EVAL_IDLE;
      carrier_q     <= '0;
      position_q    <= '0;
      group_q       <= '0;
      groups_next_q <= '0;
      drain_q       <= '0;
    end else begin
      if (eval_q == EVAL_IDLE) begin
        if (write_valid_q && write_end_q) begin
          eval_q     <= EVAL_GROUPS;
          carrier_q  <= '0;
          position_q <= '0;
          group_q    <= '0;
        end
      end else if (go) begin
        if (scan) begin
          carrier_q  <= carrier_q + 1'b1;
          position_q <= group_last ? '0 : position_q + 7'd1;
          group_q    <= group_q + carrier_index_t'(group_last);
          if (carrier_last) begin
            carrier_q  <= '0;
            position_q <= '0;
            group_q    <= '0;
            drain_q    <= 4'(DRAIN_CLOCKS);
            if (eval_q == EVAL_GROUPS) begin
              eval_q        <= EVAL_DRAIN;
              groups_next_q <= group_q + 1'b1;
            end else begin
              eval_q <= EVAL_FINISH;
            end
          end
        end else if (drain_q != '0) begin
          drain_q <= drain_q - 4'd1;
        end else if (eval_q == EVAL_DRAIN) begin
          eval_q <= EVAL_FLAGS;
        end else begin
          eval_q <= EVAL_IDLE;
        end
      end
    end
  end

  assign evaluating = (eval_q != EVAL_IDLE);

  // ---------------------------------------------------------------------------
  // Accumulator RAMs
  // ---------------------------------------------------------------------------
  logic                  acc_en;
  logic                  acc_we;
  logic [ACC_ADDR_W-1:0] acc_addr;

  always_comb begin
    acc_en   = 1'b0;
    acc_we   = 1'b0;
    acc_addr = '0;
    if (write_valid_q) begin
      acc_en   = 1'b1;
      acc_we   = 1'b1;
      acc_addr = write_word_q;
    end else if (issue) begin
      acc_en   = 1'b1;
      acc_addr = pending_pair_q.word;
    end else if (eval_read) begin
      acc_en   = 1'b1;
      acc_addr = ACC_ADDR_W'(carrier_q >> 1) + ACC_ADDR_W'(FIRST_WORD);
    end
  end

  cpd_ram_sp #(
      .DEPTH(2048),
      .WIDTH(LANES * SUM_W)
  ) u_sum_ram (
      .clk  (clk),
      .en   (acc_en),
      .we   (acc_we),
      .addr (ACC_ADDR_W'(acc_addr)),
      .wdata(write_sum_q),
      .rdata(acc_sum_rdata)
  );

  cpd_ram_sp #(
      .DEPTH(2048),
      .WIDTH(LANES * COUNT_W)
  ) u_count_ram (
      .clk  (clk),
      .en   (acc_en),
      .we   (acc_we),
      .addr (ACC_ADDR_W'(acc_addr)),
      .wdata(write_count_q),
      .rdata(acc_count_rdata)
  );

  // ---------------------------------------------------------------------------
  // Carrier stages
  // ---------------------------------------------------------------------------
  logic                               carrier_valid_q;
  logic                               carrier_flags_q;
  carrier_index_t                     carrier_index_q;
  carrier_index_t                     carrier_group_q;
  logic                               carrier_start_q;
  logic                               carrier_end_q;
  logic                               mer_fresh_q;
  logic           [             31:0] mer_hold_q;
  logic           [             31:0] group_word;
  logic                               operand_valid_q;
  logic                               operand_flags_q;
  carrier_index_t                     operand_index_q;
  carrier_index_t                     operand_group_q;
  logic                               operand_start_q;
  logic                               operand_end_q;
  logic           [        SUM_W-1:0] operand_sum_q;
  logic           [      COUNT_W-1:0] operand_count_q;
  logic           [             31:0] operand_word_q;
  logic           [  GROUP_SUM_W-1:0] group_sum_q;
  logic           [GROUP_COUNT_W-1:0] group_count_q;
  logic           [  GROUP_SUM_W-1:0] group_sum;
  logic           [GROUP_COUNT_W-1:0] group_cells;
  logic                               ratio_valid_q;
  logic           [GROUP_COUNT_W-1:0] ratio_count_q;
  logic           [  GROUP_SUM_W-1:0] ratio_sum_q;
  ratio_tag_t                         ratio_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carrier_valid_q <= 1'b0;
      operand_valid_q <= 1'b0;
      ratio_valid_q   <= 1'b0;
    end else if (go) begin
      carrier_valid_q <= scan;
      operand_valid_q <= carrier_valid_q;
      ratio_valid_q   <= operand_valid_q && (operand_flags_q || operand_end_q);
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      carrier_flags_q <= (eval_q == EVAL_FLAGS);
      carrier_index_q <= carrier_q;
      carrier_group_q <= group_q;
      carrier_start_q <= (position_q == '0);
      carrier_end_q   <= group_last;
    end
  end

  // A window read can replace the MER read data before the carrier stage runs, so the
  // group word is also kept from the clock after its read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mer_fresh_q <= 1'b0;
    end else begin
      mer_fresh_q <= flag_group_read;
    end
  end

  always_ff @(posedge clk) begin
    if (mer_fresh_q) begin
      mer_hold_q <= mer_rdata;
    end
  end

  assign group_word = mer_fresh_q ? mer_rdata : mer_hold_q;

  // The accumulators are read at even carriers and their read data holds for the odd one.
  // The group pass takes the data lanes and the flag pass the lanes with the pilots.
  logic [1:0] operand_lane;

  assign operand_lane = {carrier_flags_q, carrier_index_q[0]};

  always_ff @(posedge clk) begin
    if (go) begin
      operand_flags_q <= carrier_flags_q;
      operand_index_q <= carrier_index_q;
      operand_group_q <= carrier_group_q;
      operand_start_q <= carrier_start_q;
      operand_end_q   <= carrier_end_q;
      operand_sum_q   <= acc_sum_rdata[operand_lane];
      operand_count_q <= acc_count_rdata[operand_lane];
      if (carrier_start_q) begin
        operand_word_q <= group_word;
      end
    end
  end

  assign group_sum   = (operand_start_q ? '0 : group_sum_q) + GROUP_SUM_W'(operand_sum_q);
  assign group_cells = (operand_start_q ? '0 : group_count_q) + GROUP_COUNT_W'(operand_count_q);

  always_ff @(posedge clk) begin
    if (go && operand_valid_q) begin
      group_sum_q <= group_sum;
      group_count_q <= group_cells;
      ratio_count_q <= operand_flags_q ? GROUP_COUNT_W'(operand_count_q) : group_cells;
      ratio_sum_q <= operand_flags_q ? GROUP_SUM_W'(operand_sum_q) : group_sum;
      ratio_tag_q <= '{
          flags: operand_flags_q,
          index: operand_flags_q ? operand_index_q : operand_group_q,
          count: operand_flags_q ? GROUP_COUNT_W'(operand_count_q) : group_cells,
          group_word: operand_word_q
      };
    end
  end

  // ---------------------------------------------------------------------------
  // MER of a group or a carrier
  // ---------------------------------------------------------------------------
  logic               result_valid;
  logic signed [15:0] result_mer;
  ratio_tag_t         result_tag;

  cpd_meas_ratio #(
      .COUNT_W(GROUP_COUNT_W),
      .SUM_W  (GROUP_SUM_W),
      .TAG_W  ($bits(ratio_tag_t))
  ) u_ratio (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (go),
      .in_valid (ratio_valid_q),
      .count    (ratio_count_q),
      .sum      (ratio_sum_q),
      .in_tag   (ratio_tag_q),
      .out_valid(result_valid),
      .out_mer  (result_mer),
      .out_tag  (result_tag)
  );

  // ---------------------------------------------------------------------------
  // Group words and flags
  // ---------------------------------------------------------------------------
  logic               mer_write;
  logic        [31:0] mer_word;
  logic signed [16:0] margin;
  logic               flag;
  logic               flag_write;
  logic        [31:0] flag_bits_q;
  logic        [31:0] flag_word;
  logic        [11:0] flag_count_q;

  assign mer_write = go && result_valid && !result_tag.flags;
  assign mer_word = (result_tag.count == '0) ? '0 : {16'(result_tag.count), result_mer};

  assign margin = 17'(signed'(result_tag.group_word[15:0])) - 17'(result_mer);
  assign flag   = (result_tag.count != '0) && (result_tag.group_word[31:16] != '0)
                && (margin > signed'(17'(threshold)));
  assign flag_write = go && result_valid && result_tag.flags
                    && ((result_tag.index[4:0] == 5'd31)
                        || (result_tag.index == carrier_index_t'(WINDOW_CARRIERS - 1)));
  assign flag_word = flag_bits_q | (32'(flag) << result_tag.index[4:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_bits_q  <= '0;
      flag_count_q <= '0;
    end else if (go && result_valid && result_tag.flags) begin
      flag_bits_q  <= flag_write ? '0 : flag_word;
      flag_count_q <= flag_count_q + 12'(flag);
      if (result_tag.index == '0) begin
        flag_count_q <= 12'(flag);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result RAMs, window reads first
  // ---------------------------------------------------------------------------
  logic        mer_en;
  logic        mer_we;
  logic [11:0] mer_addr;
  logic        ingress_en;
  logic [ 6:0] ingress_addr;

  always_comb begin
    mer_en   = 1'b0;
    mer_we   = 1'b0;
    mer_addr = '0;
    if (mer_read) begin
      mer_en   = 1'b1;
      mer_addr = read_addr;
    end else if (mer_write) begin
      mer_en   = 1'b1;
      mer_we   = 1'b1;
      mer_addr = result_tag.index;
    end else if (flag_group_read) begin
      mer_en   = 1'b1;
      mer_addr = group_q;
    end
  end

  cpd_ram_sp #(
      .DEPTH(MER_WORDS),
      .WIDTH(32)
  ) u_mer_ram (
      .clk  (clk),
      .en   (mer_en),
      .we   (mer_we),
      .addr (mer_addr),
      .wdata(mer_word),
      .rdata(mer_rdata)
  );

  assign ingress_en   = ingress_read || flag_write;
  assign ingress_addr = ingress_read ? read_addr[6:0] : result_tag.index[11:5];

  cpd_ram_sp #(
      .DEPTH(FLAG_WORDS),
      .WIDTH(32)
  ) u_ingress_ram (
      .clk  (clk),
      .en   (ingress_en),
      .we   (!ingress_read),
      .addr (ingress_addr),
      .wdata(flag_word),
      .rdata(ingress_rdata)
  );

  // ---------------------------------------------------------------------------
  // Period results
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count   <= '0;
      ingress_ready <= 1'b0;
      periods       <= '0;
      ingress_count <= '0;
      mer_event     <= 1'b0;
      ingress_event <= 1'b0;
    end else begin
      mer_event     <= finish;
      ingress_event <= finish && (flag_count_q != '0);
      if (finish) begin
        group_count   <= groups_next_q;
        ingress_ready <= 1'b1;
        periods       <= periods + 16'd1;
        ingress_count <= flag_count_q;
      end
    end
  end

endmodule
