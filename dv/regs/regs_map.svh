// =============================================================================
// regs_map.svh : register map of the datasheet, as the testbench expects it
// =============================================================================

typedef enum int {
  ACC_RO,   // read only, writes get PSLVERR
  ACC_RW,   // read and write
  ACC_W1C,  // write 1 to clear
  ACC_WC,   // any write clears
  ACC_ST    // status with write-1-to-clear sticky bits
} access_e;

typedef struct {
  string       name;
  int unsigned offset;
  access_e     access;
  logic [31:0] reset;
  logic [31:0] mask;      // writable bits, or clearable bits for W1C
  bit          is_static;
} reg_entry_t;

// Every register except the S0 words, in address order
localparam int unsigned NumRegs = 69;

reg_entry_t reg_map [NumRegs] = '{
  '{"ID",               'h000, ACC_RO,  32'hC2D0_0100, 32'h0000_0000, 1'b0},
  '{"CTRL",             'h004, ACC_RW,  32'h0000_0000, 32'h0000_11F1, 1'b1},
  '{"WINDOW_START",     'h008, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"KMIN",             'h00C, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"KMAX",             'h010, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_ENABLE",     'h014, ACC_RW,  32'h0000_0000, 32'h0000_00FF, 1'b1},
  '{"NOTCH_START_0",    'h020, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_0",     'h024, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_START_1",    'h028, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_1",     'h02C, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_START_2",    'h030, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_2",     'h034, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_START_3",    'h038, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_3",     'h03C, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_START_4",    'h040, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_4",     'h044, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_START_5",    'h048, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_5",     'h04C, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_START_6",    'h050, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_6",     'h054, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_START_7",    'h058, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"NOTCH_STOP_7",     'h05C, ACC_RW,  32'h0000_0000, 32'h000F_FFFF, 1'b1},
  '{"MAN_TIMING",       'h060, ACC_RW,  32'h0000_0000, 32'h0000_1FFF, 1'b1},
  '{"MAN_NCO",          'h064, ACC_RW,  32'h0000_0000, 32'h00FF_FFFF, 1'b0},
  '{"MAN_STEP",         'h068, ACC_RW,  32'h2000_0000, 32'hFFFF_FFFF, 1'b0},
  '{"MAN_CTRL",         'h06C, ACC_RW,  32'h0000_0000, 32'h0000_0173, 1'b0},
  '{"FE_CTRL",          'h070, ACC_RW,  32'h000C_CC00, 32'h000F_FF3F, 1'b0},
  '{"FE_DC",            'h074, ACC_RW,  32'h0000_0000, 32'hFFFF_FFFF, 1'b0},
  '{"FE_IQ",            'h078, ACC_RW,  32'h0000_0000, 32'hFFFF_FFFF, 1'b0},
  '{"FE_AGC",           'h07C, ACC_RW,  32'h1000_1000, 32'hFFFF_FFFF, 1'b0},
  '{"LOOP_SHIFT",       'h080, ACC_RW,  32'h0C06_0A04, 32'h1F1F_1F1F, 1'b0},
  '{"ACQ_THRESH",       'h084, ACC_RW,  32'h999A_0300, 32'hFFFF_FFFF, 1'b0},
  '{"LOCK_THRESH",      'h088, ACC_RW,  32'h0043_0400, 32'h00FF_FFFF, 1'b0},
  '{"TIMEOUT_A",        'h08C, ACC_RW,  32'h2008_0604, 32'hFFFF_FFFF, 1'b0},
  '{"TIMEOUT_B",        'h090, ACC_RW,  32'h0000_080C, 32'h000F_FFFF, 1'b0},
  '{"MER_CTRL",         'h094, ACC_RW,  32'h0000_0C30, 32'h0000_0F7F, 1'b1},
  '{"MEAS_CTRL",        'h098, ACC_RW,  32'h0050_2824, 32'h00FF_FF77, 1'b1},
  '{"ECHO_CTRL",        'h09C, ACC_RW,  32'h0000_0015, 32'h0000_FFFF, 1'b1},
  '{"STATUS",           'h100, ACC_ST,  32'h0000_0280, 32'h0003_0000, 1'b0},
  '{"NOTCH_STAT",       'h104, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"FE_DC_STAT",       'h110, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"FE_IQ_STAT",       'h114, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"FE_AGC_STAT",      'h118, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"TS_STAT",          'h120, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"TS_CFO",           'h124, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"FFT_STAT",         'h128, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"PILOT_STAT",       'h12C, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"ACQ_STAT",         'h130, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"LOOP_STAT",        'h134, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"LOOP_CFO",         'h138, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"LOOP_SCO",         'h13C, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"EST_STAT",         'h140, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"MEAS_STAT",        'h144, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"FMT_STAT",         'h148, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"LOCK_STAT",        'h14C, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"MER_STAT",         'h150, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"ECHO_MAIN",        'h154, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"ECHO_0",           'h158, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"ECHO_1",           'h15C, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"ECHO_2",           'h160, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"COUNT_SYMBOL",     'h180, ACC_WC,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"COUNT_PREAMBLE",   'h184, ACC_WC,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"COUNT_OVERRUN",    'h188, ACC_WC,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"COUNT_FLUSH",      'h18C, ACC_WC,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"COUNT_INPUT_RATE", 'h190, ACC_WC,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"COUNT_CLIP",       'h194, ACC_WC,  32'h0000_0000, 32'h0000_0000, 1'b0},
  '{"IRQ_STATUS",       'h1C0, ACC_W1C, 32'h0000_0000, 32'h0000_1FFF, 1'b0},
  '{"IRQ_ENABLE",       'h1C4, ACC_RW,  32'h0000_0000, 32'h0000_1FFF, 1'b0},
  '{"IRQ_PENDING",      'h1C8, ACC_RO,  32'h0000_0000, 32'h0000_0000, 1'b0}
};
