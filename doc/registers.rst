Registers
---------

The register file is an APB4 completer on ``clk``. It holds the configuration of every unit,
shows their status, counts events, raises the interrupt and contains the S0 table. It also
drives the datapath reset and the acquisition sequencer. The map covers all eleven units.

Addresses are byte addresses. Every register is 32 bits wide and word aligned, and
``paddr[1:0]`` is ignored. ``pprot`` is ignored, so every access is served whatever its
protection attributes.

Address map
~~~~~~~~~~~

The following table lists the regions of the 64 KB address space. An access outside every
region, or to an unlisted word inside the register region, is refused with PSLVERR.

=============== ================= ============================================================
Region          Addresses         Contents
=============== ================= ============================================================
Configuration   0x0000 to 0x00FF  Identification, control, window, notches, manual values,
                                  front-end, loop, threshold, timeout and measurement settings
Status          0x0100 to 0x017F  Block status and the status of every unit
Counters        0x0180 to 0x01BF  Event counters
Interrupts      0x01C0 to 0x01CF  Interrupt status, enable and pending
S0 table        0x1000 to 0x1D4F  852 S0 words, word w at 0x1000 + 4·w
MER window      0x4000 to 0x7FFF  Read window into the MER memory, 4,096 words
Echo window     0x8000 to 0x8FFF  Read window into the echo profile, 1,024 words
Ingress window  0x9000 to 0x91FF  Read window into the ingress flags, 128 words
=============== ================= ============================================================

Access types
~~~~~~~~~~~~

A register access has no wait state, so PREADY is asserted in the first access cycle. S0
and read-window accesses hold PREADY low until they are done. PSTRB selects the bytes that
a write changes in RW and W1C registers and in S0 words. Reserved bits read 0 and ignore
writes. The following table defines the access types.

====== =====================================================================================
Type   Behaviour
====== =====================================================================================
RW     Read and write.
RO     Read only. A write is refused with PSLVERR and has no effect.
W1C    Write 1 to clear. Writing 0 leaves the bit unchanged.
WC     Any write clears the whole register, whatever PWDATA and PSTRB hold.
W1S    Write 1 to start an action. The bit is not stored and reads 0.
====== =====================================================================================

An access is refused with PSLVERR in the following cases. A refused write changes nothing,
and a refused read returns PRDATA 0.

* The address is not mapped.
* A write goes to an RO register or to a read window.
* A write would leave WINDOW_START outside its legal range (section `Configuration fields`_).
* An S0 word is written while CTRL.RC_ENABLE is 1 or the datapath is out of reset
  (section `S0 access`_).
* A read window is read while the datapath is in reset.
* A read window does not answer in time (section `Read windows`_).

Register summary
~~~~~~~~~~~~~~~~

The following table lists every register with its reset value. The scope column marks the
registers whose fields are static (S) or dynamic (D), as defined in section
`Configuration timing`_. ``CTRL`` is mixed, and its field table gives the scope per field.

====== =================== ====== ============ ===== ===========================================
Offset Name                Access Reset        Scope Description
====== =================== ====== ============ ===== ===========================================
0x000  ID                  RO     0xC2D0_0100        Device and revision
0x004  CTRL                RW     0x0000_0000  S, D  Enable, soft reset and operating mode
0x008  WINDOW_START        RW     0x0000_0000  S     First carrier of the tuning window
0x00C  KMIN                RW     0x0000_0000  S     Lowest carrier of the signal
0x010  KMAX                RW     0x0000_0000  S     Highest carrier of the signal
0x014  NOTCH_ENABLE        RW     0x0000_0000  S     Enable of each notch
0x020  NOTCH_START_0       RW     0x0000_0000  S     First nulled carrier of notch 0
0x024  NOTCH_STOP_0        RW     0x0000_0000  S     Last nulled carrier of notch 0
0x028  NOTCH_START_n       RW     0x0000_0000  S     Notch n = 1 to 7 at 0x020 + 8·n and
       NOTCH_STOP_n                                  0x024 + 8·n, up to 0x05C
0x060  MAN_TIMING          RW     0x0000_0000  S     Manual timing offset
0x064  MAN_NCO             RW     0x0000_0000  D     Manual NCO word
0x068  MAN_STEP            RW     0x2000_0000  D     Manual Farrow step
0x06C  MAN_CTRL            RW     0x0000_0000  D     Manual l mod Dy and filter class
0x070  FE_CTRL             RW     0x000C_CC00  D     Front-end loop control and gains
0x074  FE_DC               RW     0x0000_0000  D     DC preset or override
0x078  FE_IQ               RW     0x0000_0000  D     IQ-imbalance preset or override
0x07C  FE_AGC              RW     0x1000_1000  D     AGC gain preset and output target
0x080  LOOP_SHIFT          RW     0x0C06_0A04  D     Tracking loop gains
0x084  ACQ_THRESH          RW     0x999A_0300  D     Preamble and guard detection thresholds
0x088  LOCK_THRESH         RW     0x0043_0400  D     Lock detector threshold and counts
0x08C  TIMEOUT_A           RW     0x2008_0604  D     Acquisition state timeouts
0x090  TIMEOUT_B           RW     0x0000_080C  D     Frame and fill timeouts, release hold
0x094  MER_CTRL            RW     0x0000_0C30  S     MER group size and QAM order
0x098  MEAS_CTRL           RW     0x0050_2824  S     Measurement averaging and thresholds
0x09C  ECHO_CTRL           RW     0x0000_0015  S     CIR bin width
0x100  STATUS              RO,    see below          Block status and sticky errors
                           W1C
0x104  NOTCH_STAT          RO     0x0000_0000        Notches in use
0x110  FE_DC_STAT          RO     0x0000_0000        DC estimate
0x114  FE_IQ_STAT          RO     0x0000_0000        IQ-imbalance estimate
0x118  FE_AGC_STAT         RO     0x0000_0000        AGC gain and state
0x120  TS_STAT             RO     0x0000_0000        Guard detection and timing
0x124  TS_CFO              RO     0x0000_0000        Fractional carrier offset
0x128  FFT_STAT            RO     0x0000_0000        FFT exponent and overrun
0x12C  PILOT_STAT          RO     0x0000_0000        Pilot reference table state
0x130  ACQ_STAT            RO     0x0000_0000        Integer offset and frame phase
0x134  LOOP_STAT           RO     0x0000_0000        Lock flags and common phase error
0x138  LOOP_CFO            RO     0x0000_0000        NCO word in use
0x13C  LOOP_SCO            RO     0x0000_0000        Farrow step correction in use
0x140  EST_STAT            RO     0x0000_0000        Estimator filter class in use
0x144  MEAS_STAT           RO     0x0000_0000        Delay spread and ingress
0x148  FMT_STAT            RO     0x0000_0000        Elastic buffer level
0x14C  LOCK_STAT           RO     0x0000_0000        Phase error of the frequency lock detector
0x150  MER_STAT            RO     0x0000_0000        MER periods and ingress count
0x154  ECHO_MAIN           RO     0x0000_0000        Main path of the echo profile
0x158  ECHO_0              RO     0x0000_0000        Strongest echo
0x15C  ECHO_1              RO     0x0000_0000        Second echo
0x160  ECHO_2              RO     0x0000_0000        Third echo
0x180  COUNT_SYMBOL        WC     0x0000_0000        Data symbols emitted
0x184  COUNT_PREAMBLE      WC     0x0000_0000        Preambles drained
0x188  COUNT_OVERRUN       WC     0x0000_0000        FFT overruns
0x18C  COUNT_FLUSH         WC     0x0000_0000        Estimator flushes
0x190  COUNT_INPUT_RATE    WC     0x0000_0000        Input-rate errors
0x194  COUNT_CLIP          WC     0x0000_0000        AGC clips
0x1C0  IRQ_STATUS          W1C    0x0000_0000        Interrupt status, one bit per event
0x1C4  IRQ_ENABLE          RW     0x0000_0000        Interrupt enable, one bit per event
0x1C8  IRQ_PENDING         RO     0x0000_0000        IRQ_STATUS and IRQ_ENABLE
====== =================== ====== ============ ===== ===========================================

The status words of units 2 to 11 show whatever the units drive. While the datapath is in
reset they read their reset value, except the following. FE_DC_STAT and FE_IQ_STAT show the
presets FE_DC and FE_IQ, FE_AGC_STAT shows the preset gain FE_AGC.AGC_GAIN with AGC_SETTLED
and AGC_GEARED 0 (0x0000_1000 after a hard reset), and FMT_STAT reads 0x0001_0000 (empty
buffer, FILL_LO set).

Configuration fields
~~~~~~~~~~~~~~~~~~~~

The following table gives the fields of the control and configuration registers. Carrier
indices are absolute carrier numbers k of 20 bits.

============== ======= ============== ====== ===== =========================================
Register       Bits    Field          Access Scope Description
============== ======= ============== ====== ===== =========================================
ID             31:16   DEVICE         RO           0xC2D0
ID             15:8    MAJOR          RO           Major revision, 1
ID             7:0     MINOR          RO           Minor revision, 0
CTRL           0       ENABLE         RW     D     Datapath enable, 0 holds units 2 to 11 in
                                                   reset
CTRL           1       SOFT_RESET     W1S          Datapath reset for 4 clocks
CTRL           4       MANUAL         RW     S     Manual acquisition mode
CTRL           5       GUARD_AUTO     RW     S     Guard detected automatically
CTRL           6       GI128          RW     S     Guard 1/128 (1) or 1/64 (0) when not
                                                   automatic
CTRL           7       BW6            RW     S     6 MHz channel
CTRL           8       EST_2D         RW     S     Two-dimensional channel estimation
CTRL           12      RC_ENABLE      RW     D     Reserved cells by (21.49), latched per
                                                   symbol at release
WINDOW_START   19:0    WINDOW_START   RW     S     First carrier of the tuning window
KMIN           19:0    KMIN           RW     S     Lowest carrier of the signal
KMAX           19:0    KMAX           RW     S     Highest carrier of the signal
NOTCH_ENABLE   7:0     ENABLE         RW     S     Bit n enables notch n
NOTCH_START_n  19:0    START          RW     S     First nulled carrier of notch n
NOTCH_STOP_n   19:0    STOP           RW     S     Last nulled carrier of notch n
MAN_TIMING     12:0    MAN_TIMING     RW     S     First useful elementary sample of
                                                   symbol 0
MAN_NCO        23:0    MAN_NCO        RW     D     NCO word, cycles per input sample · 2^24,
                                                   two's complement
MAN_STEP       31:0    MAN_STEP       RW     D     Input samples per elementary sample ·
                                                   2^28 (2.0 at 8 MHz, 8/3 at 6 MHz)
MAN_CTRL       1:0     MAN_LMOD       RW     D     l mod Dy of the first data symbol
MAN_CTRL       6:4     MAN_FCLASS     RW     D     Frequency filter class
MAN_CTRL       8       FCLASS_FORCE   RW     D     Use MAN_FCLASS instead of the measured
                                                   class
FE_CTRL        0       DC_FREEZE      RW     D     Hold the DC estimate
FE_CTRL        1       DC_OVERRIDE    RW     D     Use FE_DC instead of the estimate
FE_CTRL        2       IQ_FREEZE      RW     D     Hold the IQ-imbalance estimate
FE_CTRL        3       IQ_OVERRIDE    RW     D     Use FE_IQ instead of the estimate
FE_CTRL        4       AGC_FREEZE     RW     D     Hold the AGC gain
FE_CTRL        5       AGC_OVERRIDE   RW     D     Use AGC_GAIN instead of the loop gain
FE_CTRL        11:8    DC_SHIFT       RW     D     DC loop gain 2^-(DC_SHIFT+8), reset 12.
                                                   Faster gears run over the first
                                                   2^(DC_SHIFT+8) loop samples of a run
FE_CTRL        15:12   IQ_SHIFT       RW     D     IQ loop gain 2^-(IQ_SHIFT+8), reset 12
FE_CTRL        19:16   AGC_SHIFT      RW     D     AGC loop gain 2^-(AGC_SHIFT+4), reset 12.
                                                   Faster gears run over outputs 0 to 4095
                                                   of an automatic run, and over outputs
                                                   1024 to 5119 in manual mode when the
                                                   first 1024 outputs are not settled
FE_DC          15:0    DC_I           RW     D     In-phase DC, two's complement
FE_DC          31:16   DC_Q           RW     D     Quadrature DC, two's complement
FE_IQ          15:0    IQ_GAIN        RW     D     Gain error, Q1.15
FE_IQ          31:16   IQ_PHASE       RW     D     Phase error, Q1.15 radians
FE_AGC         15:0    AGC_GAIN       RW     D     Preset or override gain, Q4.12, reset 1.0
FE_AGC         31:16   AGC_TARGET     RW     D     Output RMS target in output LSBs, reset
                                                   4096. At the reset values a complex
                                                   input RMS of 64 to 1024 LSBs is
                                                   acquired by the first period tick in
                                                   automatic mode and by elementary sample
                                                   5120 in manual mode
LOOP_SHIFT     4:0     CL_KP_SHIFT    RW     D     Carrier loop proportional shift, reset 4
LOOP_SHIFT     12:8    CL_KI_SHIFT    RW     D     Carrier loop integral shift, reset 10
LOOP_SHIFT     20:16   SL_KP_SHIFT    RW     D     Clock loop proportional shift, reset 6
LOOP_SHIFT     28:24   SL_KI_SHIFT    RW     D     Clock loop integral shift, reset 12
ACQ_THRESH     15:0    PREAMBLE       RW     D     CP power ratio for a preamble, Q8.8,
                                                   reset 3.0
ACQ_THRESH     31:16   GUARD          RW     D     Guard correlation ratio, Q0.16, reset 0.6
LOCK_THRESH    15:0    LOCK           RW     D     Phase error bound of the frequency lock,
                                                   turns · 2^16, reset 1/64 turn
LOCK_THRESH    19:16   LOCK_COUNT     RW     D     Good symbols in a row to lock, reset 3
LOCK_THRESH    23:20   LOSS_COUNT     RW     D     Bad symbols in a row to unlock, reset 4
TIMEOUT_A      7:0     AGC            RW     D     AGC state timeout in periods, reset 4
TIMEOUT_A      15:8    TIMING         RW     D     Timing state timeout in periods, reset 6
TIMEOUT_A      23:16   CFO            RW     D     Carrier offset state timeout in boundaries,
                                                   reset 8
TIMEOUT_A      31:24   PULLIN         RW     D     Pull-in state timeout in boundaries, reset 32
TIMEOUT_B      7:0     FILL           RW     D     Estimator fill state timeout in boundaries,
                                                   reset 12
TIMEOUT_B      15:8    FRAME          RW     D     Frame state timeout in boundaries, reset 8
TIMEOUT_B      19:16   HOLD           RW     D     Symbols held back from the output after
                                                   FILL is entered, reset 0
MER_CTRL       6:0     GROUP          RW     S     Carriers per MER group, 1 to 64, reset 48
MER_CTRL       11:8    QAM_LOG2       RW     S     Bits per cell of the measured QAM, 4 to
                                                   12, reset 12
MEAS_CTRL      2:0     MER_AVG        RW     S     Data symbols per MER period 2^MER_AVG,
                                                   reset 4
MEAS_CTRL      6:4     ECHO_AVG       RW     S     CIR blocks per echo period 2^ECHO_AVG,
                                                   reset 2
MEAS_CTRL      15:8    ING_THRESH     RW     S     Ingress threshold in quarter dB, reset 40
MEAS_CTRL      23:16   ECHO_THRESH    RW     S     Delay-spread threshold in quarter dB
                                                   below the main path, reset 80
ECHO_CTRL      15:0    BIN_WIDTH      RW     S     CIR bin width in 1/256 elementary sample,
                                                   1024/P for a grid of spacing P, reset 21
                                                   (P = 48)
============== ======= ============== ====== ===== =========================================

WINDOW_START must lie within 96 to 1,045,072 (2^20 - 3504), so that every carrier of the
processing span, WINDOW_START - 96 to WINDOW_START + 3503, is a 20-bit index without
wrap-around. The register file checks the value that a write would leave after the PSTRB
merge and refuses a write outside the range. The reset value 0 is outside the range, so
WINDOW_START must be written before the datapath is enabled.

KMIN and KMAX hold carrier numbers from 0 to 2^20 - 1. A signal cannot extend below carrier
0, so below a window near carrier 0 it covers at most carriers 0 to WINDOW_START - 1. The
register file stores bits 19:0 of a write without a check, so a negative carrier written in
two's complement reads back as a carrier near 2^20. A KMIN above KMAX puts every carrier
outside the signal (class NULL), which leaves no pilot to acquire or track. Software must
therefore keep KMIN at or below KMAX.

A notch whose START_n is above its STOP_n is disabled, whatever its NOTCH_ENABLE bit. The
register file applies this rule in one place: the enable of notch n that reaches the units is
NOTCH_ENABLE bit n and START_n <= STOP_n, so that no unit sees a reversed notch. The write is
accepted and reads back as written. ``NOTCH_STAT.ACTIVE`` shows the enables that the units
use. It follows the registers one clock behind while the datapath is in reset, and holds
while the datapath runs, like the static copy. A notch of a single carrier has
START_n = STOP_n.

Software must keep MER_CTRL.GROUP within 1 to 64 and MER_CTRL.QAM_LOG2 within 4 to 12,
because the register file does not check them.

Status, counter and interrupt fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following table gives the fields of the remaining registers. Signed values are two's
complement and carry no sign extension beyond their field.

============== ======= ================ ====== ==============================================
Register       Bits    Field            Access Description
============== ======= ================ ====== ==============================================
STATUS         3:0     INST_ID          RO     Instance-ID strap
STATUS         6:4     SEQ_STATE        RO     Sequencer state (section `Sequencer`_)
STATUS         7       LOOPS_OPEN       RO     Every loop held at its register value, reset 1
STATUS         8       DP_RUNNING       RO     Datapath out of reset
STATUS         9       S0_FREE          RO     S0 writable: RC_ENABLE is 0 and the datapath
                                               is in reset, reset 1
STATUS         10      TIMING_LOCK      RO     Timing lock detector locked
STATUS         11      FREQ_LOCK        RO     Frequency lock detector locked
STATUS         12      FRAME_LOCK       RO     Frame phase lock detector locked
STATUS         16      INPUT_RATE_ERROR W1C    Sticky, set by an INPUT_RATE event
STATUS         17      OVERRUN_ERROR    W1C    Sticky, set by an OVERRUN event
NOTCH_STAT     7:0     ACTIVE           RO     Bit n: notch n is enabled and START_n <=
                                               STOP_n in the configuration of the units
FE_DC_STAT     15:0    DC_I             RO     In-phase DC estimate
FE_DC_STAT     31:16   DC_Q             RO     Quadrature DC estimate
FE_IQ_STAT     15:0    IQ_GAIN          RO     Gain error estimate, Q1.15
FE_IQ_STAT     31:16   IQ_PHASE         RO     Phase error estimate, Q1.15 radians
FE_AGC_STAT    15:0    AGC_GAIN         RO     AGC gain in use, Q4.12
FE_AGC_STAT    16      AGC_SETTLED      RO     AGC settled
FE_AGC_STAT    17      AGC_GEARED       RO     Manual mode, the AGC gears run in this datapath
                                               run, so the symbols whose useful part starts
                                               before elementary sample 5120 are dropped
TS_STAT        0       GUARD_FOUND      RO     Guard detected
TS_STAT        1       GI128            RO     Detected guard is 1/128
TS_STAT        28:16   TIMING           RO     First useful sample, modulo the symbol
TS_CFO         15:0    FRAC_CFO         RO     Fractional offset, carriers · 2^16
TS_CFO         31:16   CORR_METRIC      RO     Guard correlation metric
FFT_STAT       4:0     EXPONENT         RO     Block exponent of the last transform
FFT_STAT       8       OVERRUN          RO     Overrun seen by the FFT since its reset
FFT_STAT       23:16   CIR_SKIP         RO     Grids that gave no complete CIR, saturating
PILOT_STAT     0       READY            RO     r_k table computed for the window
ACQ_STAT       7:0     INT_CFO          RO     Confirmed integer carrier offset, carriers,
                                               the shift that removes the offset
ACQ_STAT       9:8     LMOD             RO     l mod Dy of the last drained symbol
ACQ_STAT       12      INT_VALID        RO     Integer offset confirmed since the last
                                               reset or restart
ACQ_STAT       24:16   LIDX             RO     l of the last drained symbol
ACQ_STAT       28      PREAMBLE_LAST    RO     Last drained symbol was a preamble
LOOP_STAT      0       CARRIER_LOCK     RO     Carrier loop converged, the tracking loop's
                                               own flag
LOOP_STAT      1       CLOCK_LOCK       RO     Clock loop converged, the tracking loop's own
                                               flag
LOOP_STAT      2       SETTLED          RO     Loop pull-in finished, gates the release
                                               point
LOOP_STAT      31:16   CPE              RO     Common phase error, turns · 2^16
LOOP_CFO       23:0    CFO              RO     NCO word in use
LOOP_SCO       31:0    SCO              RO     Farrow step correction in use
EST_STAT       2:0     FCLASS           RO     Filter class in use
EST_STAT       15:8    GRID_DROP        RO     Grids not taken by the CIR slot, wrapping
EST_STAT       23:16   FLUSHED          RO     Data symbols emitted by a flush, wrapping,
                                               cleared by the datapath reset
EST_STAT       24      TWO_D            RO     The last data symbol emitted used time
                                               interpolation
MEAS_STAT      11:0    DELAY_SPREAD     RO     Delay spread in elementary samples
MEAS_STAT      16      INGRESS_ANY      RO     Some ingress flag set
MER_STAT       15:0    PERIODS          RO     Completed MER periods, modulo 2^16
MER_STAT       27:16   INGRESS_COUNT    RO     Carriers flagged in the last period
ECHO_MAIN      9:0     BIN              RO     CIR bin of the main path
ECHO_MAIN      15:12   UPDATES          RO     Completed echo periods, modulo 16
ECHO_MAIN      31:16   LEVEL            RO     Main path power, 0.01 dB
ECHO_0         9:0     DELAY            RO     Delay of the strongest echo from the main path,
                                               bins
ECHO_0         15      VALID            RO     The strongest echo was found
ECHO_0         31:16   LEVEL            RO     Level of the strongest echo relative to the main
                                               path, 0.01 dB
ECHO_1         9:0     DELAY            RO     Delay of the second echo from the main path,
                                               bins
ECHO_1         15      VALID            RO     The second echo was found
ECHO_1         31:16   LEVEL            RO     Level of the second echo relative to the main
                                               path, 0.01 dB
ECHO_2         9:0     DELAY            RO     Delay of the third echo from the main path,
                                               bins
ECHO_2         15      VALID            RO     The third echo was found
ECHO_2         31:16   LEVEL            RO     Level of the third echo relative to the main
                                               path, 0.01 dB
FMT_STAT       12:0    LEVEL            RO     Elastic buffer occupancy
FMT_STAT       16      FILL_LO          RO     Elastic buffer below half
LOCK_STAT      15:0    PHASE_ERROR      RO     Last phase error judged by the frequency lock
                                               detector, turns · 2^16
COUNT_*        31:0    COUNT            WC     Saturating event count
IRQ_STATUS     12:0    EVENTS           W1C    Bit e set by event e
IRQ_ENABLE     12:0    EVENTS           RW     Bit e enables event e
IRQ_PENDING    12:0    EVENTS           RO     IRQ_STATUS and IRQ_ENABLE
============== ======= ================ ====== ==============================================

After a hard reset STATUS reads 0x0000_0280 plus INST_ID.

Lock indications
~~~~~~~~~~~~~~~~

Two sets of lock flags are shown, and only the STATUS set decides lock and its loss. The
three STATUS flags are the lock detectors of section `Automatic acquisition`_. The
sequencer raises LOCK and LOCK_LOST on them alone, so software that needs
to know whether the block is locked reads ``STATUS.SEQ_STATE`` (LOCKED) together with these
flags. The two LOOP_STAT lock flags are the tracking loop's own convergence flags, defined
in its datapath section. They tell whether the carrier and clock loops have converged, are
held while ``STATUS.LOOPS_OPEN`` is 1, and read 0 in manual mode. No state change and no
event depends on them. ``LOOP_STAT.SETTLED`` is the tracking loop's pull-in flag. It is
cleared while ``STATUS.LOOPS_OPEN`` is 1 and at the clock reference, and the sequencer
enters FILL only with it set. The following table compares the six flags.

======================= ================ ============================================ =========
Flag                    Source           Judges                                       Used by
======================= ================ ============================================ =========
STATUS.TIMING_LOCK      Lock detectors   Guard correlation ratio at the framed        Sequencer
                                         position, preambles included
STATUS.FREQ_LOCK        Lock detectors   Phase error between released data symbols    Sequencer
STATUS.FRAME_LOCK       Lock detectors   Scattered-pilot comb against l mod Dy, and   Sequencer
                                         the length of a run of preambles
LOOP_STAT.CARRIER_LOCK  Tracking loop    Carrier loop phase error at each update      Software
LOOP_STAT.CLOCK_LOCK    Tracking loop    Clock loop slope and rate at each update     Software
LOOP_STAT.SETTLED       Tracking loop    Settling update made and the carrier loop's  Sequencer
                                         residual within bounds
======================= ================ ============================================ =========

The two sets can disagree for a few symbols, because they judge different quantities with
their own counts. A loss of lock is signalled only by LOCK_LOST.

Events, interrupt and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit reports events as single-clock pulses on its own event vector. The register file
ORs the vectors of all units, so an event raised by two units in the same clock is one
event. The following table gives the bit of each event in IRQ_STATUS, IRQ_ENABLE and
IRQ_PENDING, and the counter that counts it.

=== ============= ================================ ================
Bit Event         Raised when                      Counter
=== ============= ================================ ================
0   SYMBOL        A data symbol is emitted         COUNT_SYMBOL
1   PREAMBLE      A preamble is drained            COUNT_PREAMBLE
2   OVERRUN       An FFT result was not drained    COUNT_OVERRUN
3   FLUSH         The estimator flushed            COUNT_FLUSH
4   INPUT_RATE    Strobes closer than 4 clocks     COUNT_INPUT_RATE
5   CLIP          The AGC clipped                  COUNT_CLIP
6   TIMEOUT       An acquisition state timed out   none
7   LOCK          Lock was reached                 none
8   LOCK_LOST     Lock was lost                    none
9   GUARD         A guard was detected             none
10  PILOTS_READY  The pilot reference is ready     none
11  MER           The MER window was updated       none
12  INGRESS       A MER period flagged ingress     none
=== ============= ================================ ================

A data symbol is emitted when the AXI4-Stream beat that carries its TLAST is taken. This
holds for a beat taken while the datapath is in reset, whereas symbols dropped from the
elastic buffer by that reset are never emitted.

An event sets its IRQ_STATUS bit in the next clock. ``irq`` is a registered level. It is
high one clock after any bit of IRQ_STATUS and IRQ_ENABLE is set in the same clock, and it
falls one clock after the last such bit is cleared or disabled.

A counter is 32 bits wide and counts the clocks in which its event is raised. It
saturates at 0xFFFF_FFFF and is cleared by any write to it. Counters, IRQ_STATUS and the
sticky STATUS bits are cleared by the hard reset only.

S0 access
~~~~~~~~~

S0 word w is read and written at 0x1000 + 4·w. The table is a single-port RAM shared by the
APB slave and the two class streams of the pilot generator, which read one word per request.
The arriving class stream has priority over the emitted one, and both have priority over
APB, except that an APB access refused in one clock goes first in the next. A refused class
stream keeps its request until it is granted. Without a class-stream request an APB read
takes 2 wait states, a full-word write 1 and a write with a partial PSTRB 3, because it reads
the word and writes back the merge. Each of these RAM clocks can be delayed by one clock, so
PREADY is low for at most 5 clocks whatever the class streams request.

A write is admitted in its setup cycle when CTRL.RC_ENABLE is 0 and ``dp_rst_n`` is low in
that clock, as the table of section `Datapath reset`_ gives it. ``STATUS.S0_FREE`` and
``STATUS.DP_RUNNING`` follow the datapath reset one clock behind, so in the first clock of a
change the admission already follows the new state while STATUS still shows the old one. An
admitted write
reaches the RAM in one clock between its setup and its PREADY. A class-stream read that is
granted in a later clock returns the new word, and one granted earlier returns the old word.
The two never use the RAM in the same clock. Since writes need RC_ENABLE at 0, no released
symbol depends on this order.

The contents of S0 are undefined after power-up and are kept through both resets.

Read windows
~~~~~~~~~~~~

A read in a window is forwarded to the measurement unit as a one-clock request with the
window number and the word index within the window. The following table gives the mapping.

=============== ====== ==========================================
Window          Number Word index
=============== ====== ==========================================
MER             0      (paddr - 0x4000)/4, 0 to 4095
Echo profile    1      (paddr - 0x8000)/4, 0 to 1023
Ingress flags   2      (paddr - 0x9000)/4, 0 to 127
=============== ====== ==========================================

The request is made in the first access cycle. The answer is accepted in that clock or in
any of the following 8 clocks (RDWIN_MAX_WAIT), and PREADY follows one clock after it with
the answered word, so a read with an answer n clocks after the request has n + 1 wait
states. Without an answer the read ends after 9 wait states with PSLVERR and PRDATA 0. A
window read whose first access cycle falls while the datapath is in reset is refused at once
without a request. The
measurement unit answers one clock after the request, and its datapath section gives the
contents of each window.

Datapath reset
~~~~~~~~~~~~~~

``dp_rst_n`` is driven from a register. The following table gives its timing, where clock
c is the access cycle of the APB write (the clock with PSEL, PENABLE and PREADY high).

============================== ======================================================
Cause                          ``dp_rst_n``
============================== ======================================================
Hard reset                     Low from the clock after ``rst_n`` is first sampled
                               low, and until the datapath is enabled
CTRL.ENABLE written 0          Low from clock c + 1
CTRL.ENABLE written 1          High from clock c + 2, unless a soft reset is running
CTRL.SOFT_RESET written 1      Low in clocks c + 1 to c + 4, or as long as ENABLE is 0.
                               A new soft reset written during that time restarts the
                               count.
============================== ======================================================

Static fields are copied to the units in every clock in which the datapath reset is
asserted and stays asserted in the next clock. The enable therefore takes one clock longer
than the disable, so that a unit never leaves reset in the clock in which its static
configuration changes. A CTRL write that sets ENABLE together with new static fields
applies the new fields. Dynamic fields reach the units in the clock after the access cycle.

Sequencer
~~~~~~~~~

The sequencer state is shown in ``STATUS.SEQ_STATE`` with the encoding of the following
table. ``STATUS.LOOPS_OPEN`` is 1 in manual mode and, in automatic mode, in every state
before FRAME and in FRAME up to the first boundary after its entry. While it is 1 every
loop holds its register value.

===== ========= ==============================================
Value State     Meaning
===== ========= ==============================================
0     IDLE      Datapath in reset
1     AGC       AGC settling
2     TIMING    Guard detection and timing
3     CFO       Fractional carrier offset
4     FRAME     Integer carrier offset and frame phase
5     PULLIN    Loop pull-in
6     FILL      Estimator fill
7     LOCKED    Locked, or manual mode
===== ========= ==============================================

The sequencer leaves IDLE in the first clock in which the datapath runs. In manual mode it
goes to LOCKED and stays there. In automatic mode it goes to AGC and walks the states as
given in section `Automatic acquisition`_, which also defines the timeouts, the lock
detectors and the restart. The timeouts count periods of Ns elementary samples in AGC and
TIMING and symbol boundaries in the later states, and a timeout of 0 never expires.
