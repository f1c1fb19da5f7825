// =============================================================================
// cpd_fft_agu.sv : transform sequencer and butterfly address generator
// =============================================================================

module cpd_fft_agu
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Symbol transform, taken in any state
    input logic              start,
    input logic [PEAK_W-1:0] input_peak,

    // CIR transform, taken only when idle
    input logic              cir_start,
    input logic [PEAK_W-1:0] cir_peak,

    // Butterfly issue, registered
    output logic                          issue_valid,
    output logic                          issue_first,
    output logic                          issue_head,
    output logic           [ STAGE_W-1:0] issue_stage,
    output logic           [         1:0] issue_rotation,
    output logic           [TW_EXP_W-1:0] issue_exponent1,
    output bank_addr_vec_t                issue_addr,

    // First-stage scaling and the block exponent
    output logic [SHIFT_W-1:0] first_shift,
    output logic [ LEFT_W-1:0] left_shift,
    input  logic               shift_loaded,
    input  logic [SHIFT_W-1:0] stage_shift,
    output logic [  EXP_W-1:0] exponent,
    output logic               done,
    output logic               cir_done
);

  // A stage reads the banks the stage before writes, so its first issue waits
  // for the last write of that stage. The done pulse takes the same place.
  localparam int unsigned WAIT_CYCLES = 9;
  localparam int unsigned WAIT_W = 4;

  typedef enum logic [1:0] {
    XF_IDLE = 2'd0,
    XF_RUN  = 2'd1,
    XF_WAIT = 2'd2
  } xform_state_e;

  xform_state_e               state;
  logic         [STAGE_W-1:0] stage;
  logic         [ BFLY_W-1:0] bfly;
  logic         [ WAIT_W-1:0] wait_count;
  logic                       cir_mode;
  logic                       last_bfly;
  logic                       last_stage;
  logic                       head_stage;
  logic                       finishing;
  logic                       cir_finishing;
  logic                       cir_begin;

  assign last_bfly  = bfly == (cir_mode ? BFLY_W'(CIR_BFLY_COUNT - 1) : BFLY_W'(BFLY_COUNT - 1));
  assign last_stage = stage == STAGE_W'(STAGES - 1);
  assign head_stage = stage == (cir_mode ? STAGE_W'(CIR_FIRST_STAGE) : '0);
  assign cir_begin  = cir_start && !start && state == XF_IDLE;

  // ---------------------------------------------------------------------------
  // Stage sequencer
  // ---------------------------------------------------------------------------
  // A symbol start abandons a CIR transform in any state, and its own pulse
  // pair is cancelled with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= XF_IDLE;
      bfly          <= '0;
      stage         <= '0;
      wait_count    <= '0;
      cir_mode      <= 1'b0;
      finishing     <= 1'b0;
      cir_finishing <= 1'b0;
      done          <= 1'b0;
      cir_done      <= 1'b0;
    end else begin
      finishing     <= 1'b0;
      cir_finishing <= 1'b0;
      done          <= finishing;
      cir_done      <= cir_finishing && !start;
      if (start) begin
        state    <= XF_RUN;
        bfly     <= '0;
        stage    <= '0;
        cir_mode <= 1'b0;
      end else begin
        unique case (state)
          XF_IDLE: begin
            if (cir_start) begin
              state    <= XF_RUN;
              bfly     <= '0;
              stage    <= STAGE_W'(CIR_FIRST_STAGE);
              cir_mode <= 1'b1;
            end
          end
          XF_RUN: begin
            bfly <= bfly + 1'b1;
            if (last_bfly) begin
              state      <= XF_WAIT;
              wait_count <= WAIT_W'(WAIT_CYCLES - 1);
            end
          end
          XF_WAIT: begin
            wait_count <= wait_count - 1'b1;
            if (wait_count == '0) begin
              if (last_stage) begin
                state         <= XF_IDLE;
                finishing     <= !cir_mode;
                cir_finishing <= cir_mode;
              end else begin
                state <= XF_RUN;
                bfly  <= '0;
                stage <= stage + 1'b1;
              end
            end
          end
          default: state <= XF_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scaling and exponent
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_shift <= '0;
      left_shift  <= '0;
      exponent    <= '0;
    end else if (start) begin
      first_shift <= shift_of(input_peak, 1'b0);
      left_shift  <= left_of(input_peak);
      exponent    <= EXP_W'(LEFT_MAX) - EXP_W'(left_of(input_peak));
    end else if (cir_begin) begin
      first_shift <= shift_of(cir_peak, 1'b0);
      left_shift  <= left_of(cir_peak);
      exponent    <= EXP_W'(LEFT_MAX) - EXP_W'(left_of(cir_peak));
    end else if (shift_loaded) begin
      exponent <= exponent + EXP_W'(stage_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly positions
  // ---------------------------------------------------------------------------
  // Stage s combines the four positions that differ in base-4 digit 5-s.
  logic           [FFT_LOG2-1:0] bfly_wide;
  logic           [         3:0] digit_shift;
  logic           [FFT_LOG2-1:0] low_mask;
  logic           [FFT_LOG2-1:0] position    [BANKS];
  logic           [         1:0] rotation;
  logic           [TW_EXP_W-1:0] exponent1;
  bank_addr_vec_t                bank_addr;

  assign bfly_wide = FFT_LOG2'(bfly);

  always_comb begin
    unique case (stage)
      3'd0:    digit_shift = 4'd10;
      3'd1:    digit_shift = 4'd8;
      3'd2:    digit_shift = 4'd6;
      3'd3:    digit_shift = 4'd4;
      3'd4:    digit_shift = 4'd2;
      default: digit_shift = 4'd0;
    endcase
  end

  assign low_mask = (FFT_LOG2'(1) << digit_shift) - 1'b1;

  always_comb begin
    for (int p = 0; p < BANKS; p++) begin
      position[p] = ((bfly_wide & ~low_mask) << 2)
                  | (FFT_LOG2'(p) << digit_shift)
                  | (bfly_wide & low_mask);
    end
  end

  // Leg p lies in bank (rotation + p) mod 4
  assign rotation = bank_of({2'b00, bfly});

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_addr[b] = position[2'(2'(b)-rotation)][FFT_LOG2-1:2];
    end
  end

  // Twiddle exponent of leg 1 is j * 4^s, j the position within the group
  assign exponent1 = TW_EXP_W'((BFLY_W'(bfly << (2 * stage))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= state == XF_RUN && !start;
    end
  end

  always_ff @(posedge clk) begin
    issue_first     <= bfly == '0;
    issue_head      <= head_stage;
    issue_stage     <= stage;
    issue_rotation  <= rotation;
    issue_exponent1 <= exponent1;
    issue_addr      <= bank_addr;
  end

endmodule
