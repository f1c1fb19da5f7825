// =============================================================================
// cpd_regs_pkg.sv : register map, word layouts and reset values
// =============================================================================

package cpd_regs_pkg;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Address regions
  // ---------------------------------------------------------------------------
  localparam int unsigned WORD_W = 32;
  localparam int unsigned REG_INDEX_W = 7;  // register words 0x000 to 0x1FF
  localparam int unsigned CFG_INDEX_W = 6;  // configuration words 0x000 to 0x0FF
  localparam int unsigned CFG_WORDS = 2 ** CFG_INDEX_W;
  localparam int unsigned COUNT_INDEX_W = 3;
  localparam int unsigned S0_INDEX_W = 10;
  localparam int unsigned WIN_INDEX_W = 12;

  localparam logic [APB_ADDR_W-1:0] REG_LIMIT = 16'h01FF;
  localparam logic [APB_ADDR_W-1:0] S0_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] MER_BASE = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] MER_LIMIT = 16'h7FFF;
  localparam logic [APB_ADDR_W-1:0] ECHO_BASE = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] ECHO_LIMIT = 16'h8FFF;
  localparam logic [APB_ADDR_W-1:0] ING_BASE = 16'h9000;
  localparam logic [APB_ADDR_W-1:0] ING_LIMIT = 16'h91FF;

  localparam logic [1:0] SPACE_MER = 2'd0;
  localparam logic [1:0] SPACE_ECHO = 2'd1;
  localparam logic [1:0] SPACE_ING = 2'd2;

  localparam int unsigned ECHO_INDEX_W = 10;
  localparam int unsigned ING_INDEX_W = 7;

  // Legal WINDOW_START range, which keeps the whole span inside 0 to 2^20 - 1
  localparam carrier_t WINDOW_START_MIN = CARRIER_W'(SPAN_MARGIN);
  localparam carrier_t WINDOW_START_MAX = CARRIER_W'(2 ** CARRIER_W - KL1 - SPAN_MARGIN);

  // ---------------------------------------------------------------------------
  // Word indices (byte offset / 4)
  // ---------------------------------------------------------------------------
  typedef logic [REG_INDEX_W-1:0] reg_index_t;
  typedef logic [CFG_INDEX_W-1:0] cfg_index_t;

  // configuration
  localparam cfg_index_t IDX_ID = 6'd0;
  localparam cfg_index_t IDX_CTRL = 6'd1;
  localparam cfg_index_t IDX_WINDOW_START = 6'd2;
  localparam cfg_index_t IDX_KMIN = 6'd3;
  localparam cfg_index_t IDX_KMAX = 6'd4;
  localparam cfg_index_t IDX_NOTCH_ENABLE = 6'd5;
  localparam cfg_index_t IDX_NOTCH_FIRST = 6'd8;  // NOTCH_START_0, then STOP_0, ...
  localparam cfg_index_t IDX_NOTCH_LAST = 6'd23;  // NOTCH_STOP_7
  localparam cfg_index_t IDX_MAN_TIMING = 6'd24;
  localparam cfg_index_t IDX_MAN_NCO = 6'd25;
  localparam cfg_index_t IDX_MAN_STEP = 6'd26;
  localparam cfg_index_t IDX_MAN_CTRL = 6'd27;
  localparam cfg_index_t IDX_FE_CTRL = 6'd28;
  localparam cfg_index_t IDX_FE_DC = 6'd29;
  localparam cfg_index_t IDX_FE_IQ = 6'd30;
  localparam cfg_index_t IDX_FE_AGC = 6'd31;
  localparam cfg_index_t IDX_LOOP_SHIFT = 6'd32;
  localparam cfg_index_t IDX_ACQ_THRESH = 6'd33;
  localparam cfg_index_t IDX_LOCK_THRESH = 6'd34;
  localparam cfg_index_t IDX_TIMEOUT_A = 6'd35;
  localparam cfg_index_t IDX_TIMEOUT_B = 6'd36;
  localparam cfg_index_t IDX_MER_CTRL = 6'd37;
  localparam cfg_index_t IDX_MEAS_CTRL = 6'd38;
  localparam cfg_index_t IDX_ECHO_CTRL = 6'd39;

  // status
  localparam reg_index_t IDX_STATUS = 7'd64;
  localparam reg_index_t IDX_NOTCH_STAT = 7'd65;
  localparam reg_index_t IDX_FE_DC_STAT = 7'd68;
  localparam reg_index_t IDX_FE_IQ_STAT = 7'd69;
  localparam reg_index_t IDX_FE_AGC_STAT = 7'd70;
  localparam reg_index_t IDX_TS_STAT = 7'd72;
  localparam reg_index_t IDX_TS_CFO = 7'd73;
  localparam reg_index_t IDX_FFT_STAT = 7'd74;
  localparam reg_index_t IDX_PILOT_STAT = 7'd75;
  localparam reg_index_t IDX_ACQ_STAT = 7'd76;
  localparam reg_index_t IDX_LOOP_STAT = 7'd77;
  localparam reg_index_t IDX_LOOP_CFO = 7'd78;
  localparam reg_index_t IDX_LOOP_SCO = 7'd79;
  localparam reg_index_t IDX_EST_STAT = 7'd80;
  localparam reg_index_t IDX_MEAS_STAT = 7'd81;
  localparam reg_index_t IDX_FMT_STAT = 7'd82;
  localparam reg_index_t IDX_LOCK_STAT = 7'd83;
  localparam reg_index_t IDX_MER_STAT = 7'd84;
  localparam reg_index_t IDX_ECHO_MAIN = 7'd85;
  localparam reg_index_t IDX_ECHO_FIRST = 7'd86;  // ECHO_0 to ECHO_2
  localparam reg_index_t IDX_ECHO_LAST = 7'd88;

  // counters, one per event index EV_SYMBOL to EV_CLIP
  localparam int unsigned NUM_COUNTERS = 6;
  localparam reg_index_t IDX_COUNT_FIRST = 7'd96;
  localparam reg_index_t IDX_COUNT_LAST = IDX_COUNT_FIRST + reg_index_t'(NUM_COUNTERS - 1);

  // interrupts
  localparam reg_index_t IDX_IRQ_STATUS = 7'd112;
  localparam reg_index_t IDX_IRQ_ENABLE = 7'd113;
  localparam reg_index_t IDX_IRQ_PENDING = 7'd114;

  // ---------------------------------------------------------------------------
  // Identification
  // ---------------------------------------------------------------------------
  localparam logic [15:0] ID_DEVICE = 16'hC2D0;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd0;

  // ---------------------------------------------------------------------------
  // Configuration word layouts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [18:0] reserved_31_13;
    logic        rc_enable;
    logic [2:0]  reserved_11_9;
    logic        est_2d;
    logic        bw6;
    logic        gi128;
    logic        guard_auto;
    logic        manual;
    logic [1:0]  reserved_3_2;
    logic        soft_reset;
    logic        enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [22:0]         reserved_31_9;
    logic                fclass_force;
    logic                reserved_7;
    logic [FCLASS_W-1:0] man_fclass;
    logic [1:0]          reserved_3_2;
    logic [1:0]          man_lmod;
  } man_ctrl_reg_t;

  typedef struct packed {
    logic [11:0] reserved_31_20;
    logic [3:0]  agc_shift;
    logic [3:0]  iq_shift;
    logic [3:0]  dc_shift;
    logic [1:0]  reserved_7_6;
    logic        agc_override;
    logic        agc_freeze;
    logic        iq_override;
    logic        iq_freeze;
    logic        dc_override;
    logic        dc_freeze;
  } fe_ctrl_reg_t;

  // Two 16-bit fields, low half first
  typedef struct packed {
    logic [15:0] high;
    logic [15:0] low;
  } pair_reg_t;

  typedef struct packed {
    logic [2:0] reserved_31_29;
    logic [4:0] sl_ki_shift;
    logic [2:0] reserved_23_21;
    logic [4:0] sl_kp_shift;
    logic [2:0] reserved_15_13;
    logic [4:0] cl_ki_shift;
    logic [2:0] reserved_7_5;
    logic [4:0] cl_kp_shift;
  } loop_shift_reg_t;

  typedef struct packed {
    logic [7:0]  reserved_31_24;
    logic [3:0]  loss_count;
    logic [3:0]  lock_count;
    logic [15:0] lock;
  } lock_thresh_reg_t;

  typedef struct packed {
    logic [11:0] reserved_31_20;
    logic [3:0]  hold;
    logic [7:0]  frame;
    logic [7:0]  fill;
  } timeout_b_reg_t;

  typedef struct packed {
    logic [7:0] pullin;
    logic [7:0] cfo;
    logic [7:0] timing;
    logic [7:0] agc;
  } timeout_a_reg_t;

  typedef struct packed {
    logic [19:0] reserved_31_12;
    logic [3:0]  qam_log2;
    logic        reserved_7;
    logic [6:0]  group;
  } mer_ctrl_reg_t;

  typedef struct packed {
    logic [7:0] reserved_31_24;
    logic [7:0] echo_threshold;
    logic [7:0] ingress_threshold;
    logic       reserved_7;
    logic [2:0] echo_avg;
    logic       reserved_3;
    logic [2:0] mer_avg;
  } meas_ctrl_reg_t;

  // ---------------------------------------------------------------------------
  // Status word layouts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [13:0]          reserved_31_18;
    logic                 overrun_error;     // sticky, write 1 to clear
    logic                 input_rate_error;  // sticky, write 1 to clear
    logic [2:0]           reserved_15_13;
    logic                 frame_lock;
    logic                 freq_lock;
    logic                 timing_lock;
    logic                 s0_free;
    logic                 dp_running;
    logic                 loops_open;
    logic [2:0]           seq_state;
    logic [INST_ID_W-1:0] inst_id;
  } status_reg_t;

  typedef struct packed {
    logic [2:0]          reserved_31_29;
    logic [TIMING_W-1:0] timing;
    logic [13:0]         reserved_15_2;
    logic                gi128;
    logic                guard_found;
  } ts_stat_reg_t;

  typedef struct packed {
    logic [7:0]       reserved_31_24;
    logic [7:0]       cir_skips;
    logic [6:0]       reserved_15_9;
    logic             overrun_sticky;
    logic [2:0]       reserved_7_5;
    logic [EXP_W-1:0] exponent;
  } fft_stat_reg_t;

  typedef struct packed {
    logic [2:0]        reserved_31_29;
    logic              preamble_last;
    logic [2:0]        reserved_27_25;
    logic [LIDX_W-1:0] lidx;
    logic [2:0]        reserved_15_13;
    logic              int_valid;
    logic [1:0]        reserved_11_10;
    logic [1:0]        lmod;
    logic [7:0]        int_cfo;
  } acq_stat_reg_t;

  typedef struct packed {
    logic [15:0] cpe;
    logic [12:0] reserved_15_3;
    logic        settled;
    logic        clock_lock;
    logic        carrier_lock;
  } loop_stat_reg_t;

  typedef struct packed {
    logic [14:0] reserved_31_17;
    logic        ingress_any;
    logic [3:0]  reserved_15_12;
    logic [11:0] delay_spread;
  } meas_stat_reg_t;

  typedef struct packed {
    logic [3:0]  reserved_31_28;
    logic [11:0] ingress_count;
    logic [15:0] periods;
  } mer_stat_reg_t;

  typedef struct packed {
    logic [15:0] level;
    logic [3:0]  updates;
    logic [1:0]  reserved_11_10;
    logic [9:0]  bin;
  } echo_main_reg_t;

  typedef struct packed {
    logic [15:0] level;
    logic        valid;
    logic [4:0]  reserved_14_10;
    logic [9:0]  delay;
  } echo_peak_reg_t;

  typedef struct packed {
    logic [14:0] reserved_31_17;
    logic        fill_lo;
    logic [2:0]  reserved_15_13;
    logic [12:0] level;
  } fmt_stat_reg_t;

  // ---------------------------------------------------------------------------
  // Configuration masks and reset values
  // ---------------------------------------------------------------------------
  function automatic logic [WORD_W-1:0] cfg_mask(cfg_index_t index);
    if (index >= IDX_NOTCH_FIRST && index <= IDX_NOTCH_LAST) begin
      return 32'h000F_FFFF;
    end
    case (index)
      IDX_CTRL:         return 32'h0000_11F1;
      IDX_WINDOW_START: return 32'h000F_FFFF;
      IDX_KMIN:         return 32'h000F_FFFF;
      IDX_KMAX:         return 32'h000F_FFFF;
      IDX_NOTCH_ENABLE: return 32'h0000_00FF;
      IDX_MAN_TIMING:   return 32'h0000_1FFF;
      IDX_MAN_NCO:      return 32'h00FF_FFFF;
      IDX_MAN_STEP:     return 32'hFFFF_FFFF;
      IDX_MAN_CTRL:     return 32'h0000_0173;
      IDX_FE_CTRL:      return 32'h000F_FF3F;
      IDX_FE_DC:        return 32'hFFFF_FFFF;
      IDX_FE_IQ:        return 32'hFFFF_FFFF;
      IDX_FE_AGC:       return 32'hFFFF_FFFF;
      IDX_LOOP_SHIFT:   return 32'h1F1F_1F1F;
      IDX_ACQ_THRESH:   return 32'hFFFF_FFFF;
      IDX_LOCK_THRESH:  return 32'h00FF_FFFF;
      IDX_TIMEOUT_A:    return 32'hFFFF_FFFF;
      IDX_TIMEOUT_B:    return 32'h000F_FFFF;
      IDX_MER_CTRL:     return 32'h0000_0F7F;
      IDX_MEAS_CTRL:    return 32'h00FF_FF77;
      IDX_ECHO_CTRL:    return 32'h0000_FFFF;
      default:          return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [WORD_W-1:0] cfg_reset(cfg_index_t index);
    case (index)
      IDX_MAN_STEP:    return 32'h2000_0000;
      IDX_FE_CTRL:     return 32'h000C_CC00;
      IDX_FE_AGC:      return 32'h1000_1000;
      IDX_LOOP_SHIFT:  return 32'h0C06_0A04;
      IDX_ACQ_THRESH:  return 32'h999A_0300;
      IDX_LOCK_THRESH: return 32'h0043_0400;
      IDX_TIMEOUT_A:   return 32'h2008_0604;
      IDX_TIMEOUT_B:   return 32'h0000_080C;
      IDX_MER_CTRL:    return 32'h0000_0C30;
      IDX_MEAS_CTRL:   return 32'h0050_2824;
      IDX_ECHO_CTRL:   return 32'h0000_0015;
      default:         return 32'h0000_0000;
    endcase
  endfunction

  // Static words reach the units only while the datapath is in reset
  function automatic logic cfg_static(cfg_index_t index);
    if (index >= IDX_NOTCH_FIRST && index <= IDX_NOTCH_LAST) begin
      return 1'b1;
    end
    case (index)
      IDX_CTRL,
      IDX_WINDOW_START,
      IDX_KMIN,
      IDX_KMAX,
      IDX_NOTCH_ENABLE,
      IDX_MAN_TIMING,
      IDX_MER_CTRL,
      IDX_MEAS_CTRL,
      IDX_ECHO_CTRL:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

endpackage
