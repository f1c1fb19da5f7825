// =============================================================================
// cpd_pkg.sv : shared constants, types and configuration fields
// =============================================================================

package cpd_pkg;

  // ---------------------------------------------------------------------------
  // OFDM geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned FFT_N = 4096;
  localparam int unsigned FFT_LOG2 = 12;
  localparam int unsigned KL1 = 3408;
  localparam int unsigned S0_BITS = 8 * KL1;
  localparam int unsigned S0_WORDS = S0_BITS / 32;
  localparam int unsigned SPAN_MARGIN = 96;
  localparam int unsigned SPAN_CELLS = KL1 + 2 * SPAN_MARGIN;
  localparam int unsigned SPAN_HALF = SPAN_CELLS / 2;
  localparam int unsigned PILOT_STEP = 6;
  localparam int unsigned NUM_CP = 30;
  localparam int unsigned NUM_NOTCH = 8;
  localparam int unsigned NG_1_64 = 64;
  localparam int unsigned NG_1_128 = 32;
  localparam int unsigned DY = 4;
  localparam int unsigned DX_1_64 = 12;
  localparam int unsigned DX_1_128 = 24;
  localparam int unsigned NOISE_GROUP = 48;

  // Continual pilots within one KL1 block, table 21.63
  localparam logic [11:0] CP_INDEX[NUM_CP] = '{
      12'd96,
      12'd216,
      12'd306,
      12'd390,
      12'd450,
      12'd486,
      12'd780,
      12'd804,
      12'd924,
      12'd1026,
      12'd1224,
      12'd1422,
      12'd1554,
      12'd1620,
      12'd1680,
      12'd1902,
      12'd1956,
      12'd2016,
      12'd2142,
      12'd2220,
      12'd2310,
      12'd2424,
      12'd2466,
      12'd2736,
      12'd3048,
      12'd3126,
      12'd3156,
      12'd3228,
      12'd3294,
      12'd3366
  };

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned IN_W = 12;  // tuner sample
  localparam int unsigned ELEM_W = 16;  // front-end output, elementary rate
  localparam int unsigned FFT_W = 18;  // FFT data and drained cells
  localparam int unsigned EST_W = 18;  // channel estimate
  localparam int unsigned NVAR_W = 16;  // noise variance
  localparam int unsigned NVAR_EXP_W = 5;  // noise variance exponent
  localparam int unsigned OUT_W = 16;  // equalized output cell
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned CARRIER_W = 20;  // absolute carrier index
  localparam int unsigned SPAN_W = 12;  // span index 0 to SPAN_CELLS-1
  localparam int unsigned BIN_W = 12;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned LIDX_W = 9;  // data symbol index l, 0 to 447
  localparam int unsigned EXP_W = 5;  // FFT block exponent
  localparam int unsigned PHASE_W = 16;  // phase in turns, 2^16 = one turn
  localparam int unsigned WOFF_W = 12;  // window offset, elementary samples
  localparam int unsigned TIMING_W = 13;  // timing offset, elementary samples
  localparam int unsigned AGC_GEAR_END = 5120;  // manual mode, first output after the gears
  localparam int unsigned TS_PEAK_W = 3;  // correlation peak offset, elementary samples
  localparam int unsigned TS_PEAK_SEARCH = 2;  // peak search either side of the framed sample
  localparam int unsigned NCO_W = 24;
  localparam int unsigned ELEM_IDX_W = 32;  // elementary-sample index, wraps
  localparam int unsigned INT_CFO_W = 8;  // integer carrier offset
  localparam int unsigned DC_DISTANCE_W = 12;  // held carrier above 0 Hz, carriers * 2^11
  localparam int unsigned DC_TURN_W = 18;  // phase step per symbol, turns * 2^18
  localparam int unsigned DC_ZONE_W = 6;  // half-width of the erased zone near 0 Hz, carriers
  localparam int unsigned TRACK_PHASE_W = 20;  // carrier-loop phase error, turns * 2^16
  localparam int unsigned TRACK_TIMING_W = 26;  // clock-loop window error, slope units
  localparam int unsigned SLIP_CNT_W = 4;  // samples of one window slip, 1 to 8
  localparam int unsigned STEP_W = 32;  // Farrow step, STEP_FRAC fraction bits
  localparam int unsigned STEP_FRAC = 28;
  localparam int unsigned FCLASS_W = 3;  // frequency filter class
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned S0_WORD_ADDR_W = 10;  // S0 word index
  localparam int unsigned S0_WORD_W = 32;
  localparam int unsigned INST_ID_W = 4;

  typedef logic signed [IN_W-1:0] in_sample_t;
  typedef logic signed [ELEM_W-1:0] elem_sample_t;
  typedef logic signed [FFT_W-1:0] fft_sample_t;
  typedef logic signed [EST_W-1:0] est_sample_t;
  typedef logic signed [OUT_W-1:0] out_sample_t;
  typedef logic [CARRIER_W-1:0] carrier_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [LIDX_W-1:0] lidx_t;
  typedef logic signed [PHASE_W-1:0] phase_t;
  typedef logic signed [WOFF_W-1:0] woff_t;
  typedef logic [ELEM_IDX_W-1:0] elem_index_t;
  typedef logic signed [TRACK_PHASE_W-1:0] track_phase_t;
  typedef logic signed [TRACK_TIMING_W-1:0] track_timing_t;

  // ---------------------------------------------------------------------------
  // Cell classes, in decision order
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CLS_MARGIN   = 3'd0,  // span margin outside the tuning window
    CLS_NULL     = 3'd1,  // outside [Kmin, Kmax] or inside a notch
    CLS_EDGE     = 3'd2,
    CLS_CP       = 3'd3,
    CLS_SP       = 3'd4,
    CLS_RESERVED = 3'd5,
    CLS_DATA     = 3'd6,
    CLS_SPARE    = 3'd7
  } cell_class_e;

  // ---------------------------------------------------------------------------
  // Symbol descriptors
  // ---------------------------------------------------------------------------

  // Timing descriptor, set by the framer for each FFT input symbol
  typedef struct packed {
    seq_t  seq;    // sequence number, increments per framed symbol
    woff_t woff;   // window offset from the timing reference
    logic  gi128;  // guard of this symbol
  } timing_desc_t;

  // Full descriptor, completed at release and carried with the cells
  typedef struct packed {
    seq_t             seq;
    lidx_t            lidx;       // data symbol index l, meaningful for data symbols
    logic             preamble;
    logic             rc_enable;  // reserved-cell enable latched at release
    logic             gi128;
    phase_t           cpe;        // common phase error, turns * 2^16
    woff_t            woff;
    logic [EXP_W-1:0] exponent;
    logic             flush;      // estimator timeline breaks before this symbol
  } sym_desc_t;

  // ---------------------------------------------------------------------------
  // Configuration, driven by the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic     enable;
    carrier_t start;   // first carrier of the notch
    carrier_t stop;    // last carrier of the notch
  } notch_cfg_t;

  typedef struct packed {
    // control
    logic                       enable;
    logic                       bw6;                 // 6 MHz channel
    logic                       guard_auto;
    logic                       gi128;               // guard 1/128 when not automatic
    logic                       est_2d;              // two-dimensional estimation
    logic                       manual;              // manual acquisition mode
    logic                       rc_enable;           // reserved-cell enable
    // window
    carrier_t                   window_start;        // absolute index of the window's first carrier
    carrier_t                   kmin;
    carrier_t                   kmax;
    notch_cfg_t [NUM_NOTCH-1:0] notch;
    // manual values
    logic [TIMING_W-1:0]        man_timing;          // first useful sample of symbol 0
    logic signed [NCO_W-1:0]    man_nco;
    logic [STEP_W-1:0]          man_step;
    logic [1:0]                 man_lmod;            // l mod Dy of the next data symbol
    logic [FCLASS_W-1:0]        man_fclass;
    logic                       fclass_force;
    // front end
    logic                       dc_freeze;
    logic                       dc_override;
    logic                       iq_freeze;
    logic                       iq_override;
    logic                       agc_freeze;
    logic                       agc_override;
    logic [3:0]                 dc_shift;            // DC loop gain 2^-(dc_shift+8)
    logic [3:0]                 iq_shift;            // IQ loop gain 2^-(iq_shift+8)
    logic [3:0]                 agc_shift;           // AGC loop gain 2^-(agc_shift+4)
    logic signed [15:0]         dc_i_value;
    logic signed [15:0]         dc_q_value;
    logic signed [15:0]         iq_gain_value;       // gain error, Q1.15
    logic signed [15:0]         iq_phase_value;      // phase error, Q1.15 radians
    logic [15:0]                agc_gain_value;      // preset or override gain, Q4.12
    logic [15:0]                agc_target;          // output RMS target, output LSBs
    // tracking loops
    logic [4:0]                 cl_kp_shift;
    logic [4:0]                 cl_ki_shift;
    logic [4:0]                 sl_kp_shift;
    logic [4:0]                 sl_ki_shift;
    // thresholds
    logic [15:0]                preamble_threshold;  // CP power ratio, Q8.8
    logic [15:0]                guard_threshold;     // correlation ratio, Q0.16
    logic [15:0]                lock_threshold;      // CP phase error bound, turns * 2^16
    logic [3:0]                 lock_count;          // good symbols in a row to lock
    logic [3:0]                 loss_count;          // bad symbols in a row to unlock
    logic [7:0]                 timeout_agc;         // periods of Ns samples
    logic [7:0]                 timeout_timing;      // periods of Ns samples
    logic [7:0]                 timeout_cfo;         // boundaries from here on
    logic [7:0]                 timeout_frame;
    logic [7:0]                 timeout_pullin;
    logic [7:0]                 timeout_fill;
    logic [3:0]                 release_hold;        // symbols held back after FILL entry
    // measurement
    logic [6:0]                 mer_group;           // carriers per MER group, 1 to 64
    logic [3:0]                 mer_qam_log2;        // bits per cell, 4 to 12
    logic [2:0]                 mer_avg;             // 2^mer_avg data symbols per MER period
    logic [2:0]                 echo_avg;            // 2^echo_avg CIR blocks per echo period
    logic [7:0]                 ingress_threshold;   // quarter dB
    logic [7:0]                 echo_threshold;      // quarter dB below the main path
    logic [15:0]                echo_bin_width;      // 1/256 elementary sample
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Status, one record per unit, read through the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [15:0] dc_i;
    logic signed [15:0] dc_q;
    logic signed [15:0] iq_gain;
    logic signed [15:0] iq_phase;
    logic [15:0]        agc_gain;
    logic               agc_settled;
    logic               agc_geared;   // manual mode, gears after the first block
  } fe_status_t;

  typedef struct packed {
    logic                guard_found;
    logic                gi128;        // detected guard
    logic [TIMING_W-1:0] timing;       // detected first useful sample, modulo symbol
    phase_t              frac_cfo;     // carriers * 2^16, within +-0.5 carrier
    logic [15:0]         corr_metric;
  } ts_status_t;

  localparam int unsigned CIR_SKIP_W = 8;  // saturating count of skipped CIR slots

  typedef struct packed {
    logic [CIR_SKIP_W-1:0] cir_skips;       // grids that gave no complete CIR
    logic [EXP_W-1:0]      exponent;        // exponent of the last transform
    logic                  overrun_sticky;
  } fft_status_t;

  typedef struct packed {
    logic ready;  // r_k table computed for the window
  } pilot_status_t;

  typedef struct packed {
    logic signed [7:0] int_cfo;        // confirmed integer offset, carriers, removes the offset
    logic              int_valid;
    logic [1:0]        lmod;           // l mod Dy of the last released symbol
    lidx_t             lidx;
    logic              preamble_last;  // last released symbol was a preamble
  } acq_status_t;

  typedef struct packed {
    logic                     carrier_lock;
    logic                     clock_lock;
    logic                     settled;       // pull-in finished
    logic signed [NCO_W-1:0]  cfo;           // NCO word in use
    logic signed [STEP_W-1:0] sco;           // Farrow step correction in use
    phase_t                   cpe;
  } loop_status_t;

  typedef struct packed {
    logic [FCLASS_W-1:0] fclass;      // filter class in use
    logic [7:0]          grid_drops;  // grids not exported, wrapping
    logic [7:0]          flushed;     // data symbols emitted by a flush, wrapping
    logic                two_d;       // last emitted data symbol interpolated in time
  } est_status_t;

  typedef struct packed {
    logic   timing_lock;
    logic   freq_lock;
    logic   frame_lock;
    phase_t phase_error;  // last judged by the frequency detector
  } lock_status_t;

  typedef struct packed {
    logic [9:0]         delay;  // bins from the main path
    logic               valid;
    logic signed [15:0] level;  // 0.01 dB relative to the main path
  } echo_peak_t;

  typedef struct packed {
    logic [11:0]         delay_spread;   // elementary samples
    logic                ingress_any;
    logic [11:0]         ingress_count;
    logic [15:0]         mer_periods;
    logic [9:0]          main_bin;
    logic [3:0]          echo_updates;
    logic [15:0]         main_level;     // 0.01 dB
    echo_peak_t [2:0]    echo;           // echo[0] strongest
  } meas_status_t;

  typedef struct packed {
    logic        fill_lo;  // elastic buffer below half
    logic [12:0] level;    // elastic buffer occupancy
  } fmt_status_t;

  // ---------------------------------------------------------------------------
  // Sequencer states
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_AGC    = 3'd1,
    SEQ_TIMING = 3'd2,
    SEQ_CFO    = 3'd3,
    SEQ_FRAME  = 3'd4,
    SEQ_PULLIN = 3'd5,
    SEQ_FILL   = 3'd6,
    SEQ_LOCKED = 3'd7
  } seq_state_e;

  // ---------------------------------------------------------------------------
  // Interrupt and event bits
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_W = 13;
  localparam int unsigned EV_SYMBOL = 0;  // data symbol emitted
  localparam int unsigned EV_PREAMBLE = 1;  // preamble detected
  localparam int unsigned EV_OVERRUN = 2;  // FFT result not drained in time
  localparam int unsigned EV_FLUSH = 3;  // estimator flushed
  localparam int unsigned EV_INPUT_RATE = 4;  // input strobes closer than 4 clocks
  localparam int unsigned EV_CLIP = 5;  // AGC clipping
  localparam int unsigned EV_TIMEOUT = 6;  // acquisition state timeout
  localparam int unsigned EV_LOCK = 7;  // lock reached
  localparam int unsigned EV_LOCK_LOST = 8;
  localparam int unsigned EV_GUARD = 9;  // guard detected
  localparam int unsigned EV_PILOTS_RDY = 10;  // pilot reference table ready
  localparam int unsigned EV_MER = 11;  // MER window updated
  localparam int unsigned EV_INGRESS = 12;  // a MER period flagged ingress

endpackage
