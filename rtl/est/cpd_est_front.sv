// =============================================================================
// cpd_est_front.sv : input derotation, segments and least-squares pilots
// =============================================================================

module cpd_est_front
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // symbol settings, stable for the whole symbol
    input  logic                          symbol_start,
    input  logic                          preamble,
    input  phase_t                        cpe,
    input  woff_t                         woff,
    input  carrier_t                      first_carrier,
    input  logic        [BLOCK_POS_W-1:0] first_block,
    input  logic        [GRID_STEP_W-1:0] step,
    input  logic        [GRID_STEP_W-1:0] first_phase,
    input  carrier_t                      kmin,
    input  carrier_t                      kmax,
    input  notch_cfg_t  [  NUM_NOTCH-1:0] notch,
    // joined cell and class
    output logic                          enable,
    input  logic                          in_valid,
    input  fft_sample_t                   in_i,
    input  fft_sample_t                   in_q,
    input  span_t                         in_span,
    input  cell_class_e                   in_cls,
    input  logic                          in_sign,
    input  logic                          in_pilot,
    input  est_sample_t                   in_pilot_i,
    input  est_sample_t                   in_pilot_q,
    // look-ahead line
    output logic                          line_push,
    output line_t                         line_data,
    input  logic                          line_space,
    // grid events
    output logic                          event_valid,
    input  logic                          event_ready,
    output logic                          seg_start,
    output logic                          edge_start,
    output logic                          on_grid,
    output logic                          continual,
    output logic                          seg_end,
    output logic                          edge_end,
    output complex_t                      ls,
    output span_t                         event_span,
    output logic        [GRID_STEP_W-1:0] grid_phase,
    output grid_t                         grid
);

  localparam int unsigned RAMP_W = WOFF_W + SPAN_W + 1;
  localparam int unsigned LS_W = FFT_W + LS_FRAC + 1;
  localparam int unsigned SIDE_PIPE = ROT_LATENCY;
  localparam int unsigned PIPE_STAGES = 1 + ROT_LATENCY + 1;
  localparam int unsigned LAST_STAGE = PIPE_STAGES - 1;
  localparam int unsigned WINDOW_FIRST = SPAN_MARGIN;
  localparam int unsigned WINDOW_END = SPAN_MARGIN + KL1;
  localparam int unsigned SPAN_LAST = SPAN_CELLS - 1;
  localparam int unsigned CREDITS = PIPE_STAGES + 2;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(CREDITS + 1);

  typedef struct packed {
    span_t                  span;
    cell_class_e            cls;
    logic                   live;
    logic                   edge_pilot;
    logic                   seg_start;
    logic                   seg_end;
    logic                   margin_continual;
    logic [GRID_STEP_W-1:0] grid_phase;
    grid_t                  grid;
  } side_t;

  function automatic logic carrier_live(input carrier_t low, input carrier_t high,
                                        input notch_cfg_t [NUM_NOTCH-1:0] notches,
                                        input carrier_t k);
    logic notched;
    notched = 1'b0;
    for (int n = 0; n < NUM_NOTCH; n++) begin
      if (notches[n].enable && k >= notches[n].start && k <= notches[n].stop) begin
        notched = 1'b1;
      end
    end
    carrier_live = (k >= low) && (k <= high) && !notched;
  endfunction

  function automatic logic carrier_edge(input carrier_t low, input carrier_t high,
                                        input notch_cfg_t [NUM_NOTCH-1:0] notches,
                                        input carrier_t k);
    logic beside;
    beside = 1'b0;
    for (int n = 0; n < NUM_NOTCH; n++) begin
      if (notches[n].enable && (k + 1'b1 == notches[n].start || k == notches[n].stop + 1'b1)) begin
        beside = 1'b1;
      end
    end
    carrier_edge = (k == low) || (k == high) || beside;
  endfunction

  function automatic est_sample_t scale_pilot(input fft_sample_t value, input logic negate);
    logic signed [LS_W-1:0] product;
    logic signed [LS_W-1:0] magnitude;
    logic signed [LS_W-1:0] scaled;
    product   = LS_W'(value) * LS_W'(LS_SCALE);
    magnitude = (product < 0) ? -product : product;
    scaled    = (magnitude + LS_W'(1 << (LS_FRAC - 1))) >>> LS_FRAC;
    if ((product < 0) != negate) begin
      scaled = -scaled;
    end
    scale_pilot = EST_W'(scaled);
  endfunction

  typedef struct packed {
    fft_sample_t i;
    fft_sample_t q;
    complex_t    ls;
    side_t       side;
    logic        sign;
  } result_t;

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  // The pipeline never stalls. A cell is taken only against a credit, and the
  // credits cover every cell in the pipeline and the result queue, so the
  // enable offered to the core is a register and the stage registers need no
  // enable of their own.
  logic [PIPE_STAGES-1:0] stage_valid;
  logic                   accept;
  logic                   pop;
  logic [   CREDIT_W-1:0] credit_used;
  logic [   CREDIT_W-1:0] credit_next;
  logic                   credit_free;

  assign accept      = in_valid && credit_free;
  assign credit_next = credit_used + CREDIT_W'(accept) - CREDIT_W'(pop);
  assign enable      = credit_free;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      credit_used <= '0;
      credit_free <= 1'b1;
    end else begin
      credit_used <= credit_next;
      credit_free <= credit_next < CREDIT_W'(CREDITS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LAST_STAGE-1:0], accept};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: capture and grid counter
  // ---------------------------------------------------------------------------
  logic  [GRID_STEP_W-1:0] last_phase;
  grid_t                   last_grid;
  logic  [GRID_STEP_W-1:0] count_phase;
  grid_t                   count_grid;
  logic  [BLOCK_POS_W-1:0] last_block;
  logic  [BLOCK_POS_W-1:0] count_block;

  always_comb begin
    if (in_span == '0) begin
      count_phase = first_phase;
      count_grid  = '0;
      count_block = first_block;
    end else begin
      count_phase = (last_phase == step - 1'b1) ? '0 : last_phase + 1'b1;
      count_grid  = (last_phase == step - 1'b1) ? last_grid + 1'b1 : last_grid;
      count_block = (last_block == BLOCK_POS_W'(KL1 - 1)) ? '0 : last_block + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_phase <= '0;
      last_grid  <= '0;
      last_block <= '0;
    end else if (accept) begin
      last_phase <= count_phase;
      last_grid  <= count_grid;
      last_block <= count_block;
    end
  end

  fft_sample_t                   s1_i;
  fft_sample_t                   s1_q;
  side_t                         s1_side;
  logic                          s1_sign;
  logic                          s1_pilot;
  complex_t                      s1_pilot_value;
  logic        [      BIN_W-1:0] s1_ramp;
  carrier_t                      s1_carrier;
  logic        [BLOCK_POS_W-1:0] s1_block;

  always_ff @(posedge clk) begin
    s1_i               <= in_i;
    s1_q               <= in_q;
    s1_sign            <= in_sign;
    s1_pilot           <= in_pilot;
    s1_pilot_value     <= '{i: in_pilot_i, q: in_pilot_q};
    s1_side            <= '0;
    s1_side.span       <= in_span;
    s1_side.cls        <= in_cls;
    s1_side.grid_phase <= count_phase;
    s1_side.grid       <= count_grid;
    s1_ramp            <= BIN_W'(RAMP_W'(woff) * (RAMP_W'(in_span) - RAMP_W'(SPAN_CENTRE)));
    s1_carrier         <= first_carrier + CARRIER_W'(in_span);
    s1_block           <= count_block;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: derotation phase and segment borders
  // ---------------------------------------------------------------------------
  // The window offset ramp is 2 pi woff m / 4096 at bin m, sixteen phase units
  // per sample and bin.
  phase_t  input_phase;
  logic    live;
  logic    live_next;
  logic    edge_position;
  logic    live_before;
  side_t   side_pipe [SIDE_PIPE];
  logic [SIDE_PIPE-1:0] sign_pipe;
  logic [SIDE_PIPE-1:0] pilot_pipe;
  complex_t pilot_value_pipe[SIDE_PIPE];

  assign input_phase = preamble ? '0 : phase_t'(-(cpe + phase_t'({s1_ramp, 4'd0})));
  // Segments run into the span margins, where the class is always CLS_MARGIN,
  // so signal edges and notch borders come from the carrier compare.
  assign live = !preamble && carrier_live(kmin, kmax, notch, s1_carrier);
  assign live_next = s1_side.span < span_t'(SPAN_LAST) && carrier_live(
      kmin, kmax, notch, s1_carrier + 1'b1
  );
  assign edge_position = carrier_edge(kmin, kmax, notch, s1_carrier);

  // Continual pilots of the margins, which the class stream marks as margin
  // cells only
  logic in_margin;
  logic block_continual;

  assign in_margin = s1_side.span < span_t'(WINDOW_FIRST) || s1_side.span >= span_t'(WINDOW_END);

  always_comb begin
    block_continual = 1'b0;
    for (int c = 0; c < NUM_CP; c++) begin
      block_continual = block_continual | (s1_block == BLOCK_POS_W'(CP_INDEX[c]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      live_before <= 1'b0;
    end else if (stage_valid[0]) begin
      live_before <= live;
    end
  end

  always_ff @(posedge clk) begin
    sign_pipe                     <= {sign_pipe[SIDE_PIPE-2:0], s1_sign};
    pilot_pipe                    <= {pilot_pipe[SIDE_PIPE-2:0], s1_pilot};
    pilot_value_pipe[0]           <= s1_pilot_value;
    side_pipe[0]                  <= s1_side;
    side_pipe[0].live             <= live;
    side_pipe[0].edge_pilot       <= live && edge_position;
    side_pipe[0].seg_start        <= live && !live_before;
    side_pipe[0].seg_end          <= live && !live_next;
    side_pipe[0].margin_continual <= live && in_margin && block_continual && !edge_position;
    if (preamble) begin
      side_pipe[0].cls <= (s1_side.span < span_t'(WINDOW_FIRST) ||
                           s1_side.span >= span_t'(WINDOW_END)) ? CLS_MARGIN : CLS_DATA;
    end
    for (int p = 1; p < SIDE_PIPE; p++) begin
      side_pipe[p]        <= side_pipe[p-1];
      pilot_value_pipe[p] <= pilot_value_pipe[p-1];
    end
  end

  est_sample_t derotated_i;
  est_sample_t derotated_q;

  cpd_est_rotator u_derotate (
      .clk  (clk),
      .en   (1'b1),
      .in_i (s1_i),
      .in_q (s1_q),
      .phase(input_phase),
      .out_i(derotated_i),
      .out_q(derotated_q)
  );

  // ---------------------------------------------------------------------------
  // Stage 6: least-squares estimate at pilots
  // ---------------------------------------------------------------------------
  // A time-interpolated pilot from the timeline replaces the cell's own value.
  fft_sample_t s6_i;
  fft_sample_t s6_q;
  complex_t    s6_ls;
  side_t       s6_side;
  logic        s6_sign;

  always_ff @(posedge clk) begin
    s6_i <= derotated_i;
    s6_q <= derotated_q;
    if (pilot_pipe[SIDE_PIPE-1]) begin
      s6_ls <= pilot_value_pipe[SIDE_PIPE-1];
    end else begin
      s6_ls.i <= scale_pilot(derotated_i, sign_pipe[SIDE_PIPE-1]);
      s6_ls.q <= scale_pilot(derotated_q, sign_pipe[SIDE_PIPE-1]);
    end
    s6_side <= side_pipe[SIDE_PIPE-1];
    s6_sign <= sign_pipe[SIDE_PIPE-1];
  end

  // ---------------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------------
  result_t                     result;
  result_t                     head;
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic                        head_valid;
  logic                        wants_event;

  assign result = '{i: s6_i, q: s6_q, ls: s6_ls, side: s6_side, sign: s6_sign};

  cpd_est_fifo #(
      .DEPTH  (CREDITS),
      .WIDTH  ($bits(result_t)),
      .OUT_REG(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n && !symbol_start),
      .push     (stage_valid[LAST_STAGE]),
      .push_data(result),
      .pop      (pop),
      .pop_data (head),
      .count    (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Outputs of the queue head
  // ---------------------------------------------------------------------------
  assign head_valid = queue_count != '0;
  assign wants_event = head.side.live &&
                       (head.side.seg_start || head.side.seg_end || head.side.grid_phase == '0);
  assign pop = head_valid && line_space && (!wants_event || event_ready);

  assign line_push = pop;
  assign line_data = '{
          i: head.i,
          q: head.q,
          cls: head.side.cls,
          span: head.side.span,
          live: head.side.live,
          sign: head.sign
      };

  assign event_valid = head_valid && line_space && wants_event;
  assign seg_start = head.side.seg_start;
  assign edge_start = head.side.seg_start && head.side.edge_pilot;
  assign on_grid = head.side.grid_phase == '0;
  assign continual = head.side.cls == CLS_CP || head.side.margin_continual;
  assign seg_end = head.side.seg_end;
  assign edge_end = head.side.seg_end && head.side.edge_pilot;
  assign ls = head.ls;
  assign event_span = head.side.span;
  assign grid_phase = head.side.grid_phase;
  assign grid = head.side.grid;

endmodule
