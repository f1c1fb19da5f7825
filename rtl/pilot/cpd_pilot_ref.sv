// =============================================================================
// cpd_pilot_ref.sv : pilot reference table and continual-pilot list
// =============================================================================

module cpd_pilot_ref
  import cpd_pkg::*;
#(
    localparam int unsigned S0_POS_W = 15,
    localparam int unsigned KL1_POS_W = 12,
    localparam int unsigned SP_POS_W = 7,
    localparam int unsigned STEP_POS_W = 3,
    localparam int unsigned RK_BITS = SPAN_CELLS / PILOT_STEP + 1,
    localparam int unsigned RK_IDX_W = $clog2(RK_BITS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  carrier_t                          window_start,
    input  carrier_t                          kmin,
    input  carrier_t                          kmax,
    input  notch_cfg_t       [ NUM_NOTCH-1:0] notch,
    // table and span origin
    output logic                              table_ready,
    output logic                              ready_pulse,
    output logic             [   RK_BITS-1:0] rk,
    output carrier_t                          span_origin,
    output logic             [  S0_POS_W-1:0] origin_mod_s0,
    output logic             [ KL1_POS_W-1:0] origin_mod_kl1,
    output logic             [  SP_POS_W-1:0] origin_mod_96,
    output logic             [STEP_POS_W-1:0] origin_mod_6,
    // continual-pilot list
           cpd_cplist_if.gen                  cplist
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned REDUCE_STEPS = 22;
  localparam int unsigned REDUCE_W = 5;
  localparam int unsigned CP_SLOTS = NUM_CP + 2;
  localparam int unsigned CP_COUNT_W = $clog2(CP_SLOTS + 1);
  localparam int unsigned CP_PTR_W = $clog2(CP_SLOTS);
  localparam int unsigned WP_LEN = 11;
  localparam int unsigned W_LEN = 10;
  localparam int unsigned JUMP_W = 11;

  // Shift-subtract divisors, one subtraction per step. The KL1 residue is
  // taken from the 27264 residue, and the 96 residue starts again from the
  // 27264 residue because KL1 is not a multiple of 96.
  localparam logic [CARRIER_W-1:0] REDUCE_SUB[REDUCE_STEPS] = '{
      20'd872448,
      20'd436224,
      20'd218112,
      20'd109056,
      20'd54528,
      20'd27264,
      20'd13632,
      20'd6816,
      20'd3408,
      20'd24576,
      20'd12288,
      20'd6144,
      20'd3072,
      20'd1536,
      20'd768,
      20'd384,
      20'd192,
      20'd96,
      20'd48,
      20'd24,
      20'd12,
      20'd6
  };
  localparam int unsigned STEP_S0 = 5;
  localparam int unsigned STEP_KL1 = 8;
  localparam int unsigned STEP_RELOAD = 9;
  localparam int unsigned STEP_96 = 17;
  localparam int unsigned STEP_LAST = 21;

  localparam logic [KL1_POS_W-1:0] KL1_LAST_PILOT = KL1_POS_W'(KL1 - PILOT_STEP);

  typedef enum logic [2:0] {
    REF_LOAD   = 3'd0,
    REF_REDUCE = 3'd1,
    REF_FOLD   = 3'd2,
    REF_JUMP   = 3'd3,
    REF_WALK   = 3'd4,
    REF_DONE   = 3'd5
  } ref_state_e;

  // ---------------------------------------------------------------------------
  // Sequence generators
  // ---------------------------------------------------------------------------

  // Bit 0 holds the current term, higher bits the following ones.
  function automatic logic [WP_LEN-1:0] wp_advance(input logic [WP_LEN-1:0] state,
                                                   input int unsigned steps);
    logic [WP_LEN-1:0] next;
    next = state;
    for (int n = 0; n < steps; n++) begin
      next = {next[2] ^ next[0], next[WP_LEN-1:1]};
    end
    return next;
  endfunction

  function automatic logic [W_LEN-1:0] w_advance(input logic [W_LEN-1:0] state);
    return {state[3] ^ state[0], state[W_LEN-1:1]};
  endfunction

  // Residue modulo 2047 by end-around folding, because 2048 = 1 (mod 2047)
  function automatic logic [JUMP_W-1:0] mod_2047(input carrier_t value);
    logic [  JUMP_W:0] partial;
    logic [JUMP_W-1:0] folded;
    partial = {1'b0, value[JUMP_W-1:0]} + (JUMP_W + 1)'(value[CARRIER_W-1:JUMP_W]);
    folded  = partial[JUMP_W-1:0] + JUMP_W'(partial[JUMP_W]);
    return (folded == '1) ? '0 : folded;
  endfunction

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  ref_state_e                 state;
  logic       [ REDUCE_W-1:0] step;
  carrier_t                   remainder;
  carrier_t                   remainder_next;
  carrier_t                   reduce_in;
  carrier_t                   window_end;
  carrier_t                   walk_carrier;
  carrier_t                   store_start;
  logic       [   JUMP_W-1:0] jump_left;
  logic       [   WP_LEN-1:0] wp_state;
  logic       [    W_LEN-1:0] w_state;
  logic       [KL1_POS_W-1:0] kl1_position;
  logic                       chain;
  logic                       storing;
  logic       [ RK_IDX_W-1:0] rk_index;

  logic                       pilot_ref;
  logic                       store_now;
  logic                       cp_here;
  logic                       carrier_null;

  assign span_origin = window_start - CARRIER_W'(SPAN_MARGIN);
  assign window_end = window_start + CARRIER_W'(KL1 - 1);

  assign reduce_in = (step == REDUCE_W'(STEP_RELOAD)) ? CARRIER_W'(origin_mod_s0) : remainder;
  assign remainder_next = (reduce_in >= REDUCE_SUB[step]) ? reduce_in - REDUCE_SUB[step] :
      reduce_in;

  // Chain restarts at every multiple of KL1
  assign pilot_ref = (wp_state[0] ^ w_state[0]) ^ ((kl1_position == '0) ? 1'b0 : chain);
  assign store_now = storing || (walk_carrier == store_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= REF_LOAD;
      step           <= '0;
      remainder      <= '0;
      origin_mod_s0  <= '0;
      origin_mod_kl1 <= '0;
      origin_mod_96  <= '0;
      origin_mod_6   <= '0;
      walk_carrier   <= '0;
      store_start    <= '0;
      jump_left      <= '0;
      wp_state       <= '1;
      w_state        <= '1;
      kl1_position   <= '0;
      chain          <= 1'b0;
      storing        <= 1'b0;
      rk_index       <= '0;
      ready_pulse    <= 1'b0;
    end else begin
      ready_pulse <= 1'b0;
      unique case (state)

        // Residues of the span origin
        REF_LOAD: begin
          remainder <= span_origin;
          step      <= '0;
          state     <= REF_REDUCE;
        end

        REF_REDUCE: begin
          remainder <= remainder_next;
          step      <= step + 1'b1;
          if (step == REDUCE_W'(STEP_S0)) begin
            origin_mod_s0 <= remainder_next[S0_POS_W-1:0];
          end
          if (step == REDUCE_W'(STEP_KL1)) begin
            origin_mod_kl1 <= remainder_next[KL1_POS_W-1:0];
            walk_carrier   <= span_origin - remainder_next;
          end
          if (step == REDUCE_W'(STEP_96)) begin
            origin_mod_96 <= remainder_next[SP_POS_W-1:0];
          end
          if (step == REDUCE_W'(STEP_LAST)) begin
            origin_mod_6 <= remainder_next[STEP_POS_W-1:0];
            state        <= REF_FOLD;
          end
        end

        // Bring the w' generator to the first walked carrier
        REF_FOLD: begin
          jump_left   <= mod_2047(walk_carrier);
          store_start <= span_origin - CARRIER_W'(origin_mod_6);
          wp_state    <= '1;
          w_state     <= '1;
          state       <= REF_JUMP;
        end

        REF_JUMP: begin
          if (jump_left == '0) begin
            kl1_position <= '0;
            chain        <= 1'b0;
            storing      <= 1'b0;
            rk_index     <= '0;
            state        <= REF_WALK;
          end else begin
            jump_left <= jump_left - 1'b1;
            wp_state  <= wp_advance(wp_state, 1);
          end
        end

        // Differential chain over multiples of 6
        REF_WALK: begin
          chain        <= pilot_ref;
          walk_carrier <= walk_carrier + CARRIER_W'(PILOT_STEP);
          wp_state     <= wp_advance(wp_state, PILOT_STEP);
          if (kl1_position == KL1_LAST_PILOT) begin
            kl1_position <= '0;
            w_state      <= '1;
          end else begin
            kl1_position <= kl1_position + KL1_POS_W'(PILOT_STEP);
            w_state      <= w_advance(w_state);
          end
          if (store_now) begin
            storing  <= 1'b1;
            rk_index <= rk_index + 1'b1;
            if (rk_index == RK_IDX_W'(RK_BITS - 1)) begin
              ready_pulse <= 1'b1;
              state       <= REF_DONE;
            end
          end
        end

        REF_DONE: begin
        end

        default: begin
          state <= REF_LOAD;
        end
      endcase
    end
  end

  assign table_ready = (state == REF_DONE);

  // ---------------------------------------------------------------------------
  // Reference table
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state == REF_WALK && store_now) begin
      rk[rk_index] <= pilot_ref;
    end
  end

  // ---------------------------------------------------------------------------
  // Continual pilots of the window
  // ---------------------------------------------------------------------------
  logic  [CP_COUNT_W-1:0] cp_count;
  span_t                  cp_span   [CP_SLOTS];
  logic  [  CP_SLOTS-1:0] cp_sign;
  logic                   cp_record;

  cpd_pilot_span u_span (
      .carrier     (walk_carrier),
      .kl1_position(kl1_position),
      .kmin        (kmin),
      .kmax        (kmax),
      .notch       (notch),
      .is_null     (carrier_null),
      /* verilator lint_off PINCONNECTEMPTY */
      // Edge pilots are not listed, only continual pilots
      .is_edge     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .is_cp       (cp_here)
  );

  assign cp_record = (state == REF_WALK) && cp_here && !carrier_null &&
      (walk_carrier >= window_start) && (walk_carrier <= window_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cp_count <= '0;
    end else if (cp_record) begin
      cp_count <= cp_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cp_record) begin
      cp_span[CP_PTR_W'(cp_count)] <= SPAN_W'(walk_carrier - span_origin);
      cp_sign[CP_PTR_W'(cp_count)] <= pilot_ref;
    end
  end

  // ---------------------------------------------------------------------------
  // List pass
  // ---------------------------------------------------------------------------
  logic                  list_pending;
  logic                  list_active;
  logic [CP_COUNT_W-1:0] list_ptr;
  logic                  list_load;
  logic                  list_final;
  logic                  list_begin;

  // A start during a pass asks for one more pass
  assign list_begin = !list_active && list_pending && table_ready;
  assign list_load  = list_active && (!cplist.valid || cplist.ready);
  assign list_final = (cp_count == '0) || (list_ptr == cp_count - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_pending <= 1'b0;
      list_active  <= 1'b0;
      list_ptr     <= '0;
      cplist.valid <= 1'b0;
      cplist.span  <= '0;
      cplist.sign  <= 1'b0;
      cplist.last  <= 1'b0;
      cplist.empty <= 1'b0;
    end else begin
      list_pending <= cplist.start || (list_pending && !list_begin);
      if (list_begin) begin
        list_active <= 1'b1;
        list_ptr    <= '0;
      end

      if (list_load) begin
        cplist.valid <= 1'b1;
        cplist.empty <= (cp_count == '0);
        cplist.last  <= list_final;
        cplist.span  <= (cp_count == '0) ? '0 : cp_span[CP_PTR_W'(list_ptr)];
        cplist.sign  <= (cp_count == '0) ? 1'b0 : cp_sign[CP_PTR_W'(list_ptr)];
        list_ptr     <= list_ptr + 1'b1;
        if (list_final) begin
          list_active <= 1'b0;
        end
      end else if (cplist.ready) begin
        cplist.valid <= 1'b0;
      end
    end
  end

endmodule
