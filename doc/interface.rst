=============================================
Coping-Demod DVB-C2 inner receiver, interface
=============================================

.. sectnum::
   :depth: 3

Design
------

Coping-Demod is the inner receiver of one DVB-C2 tuning window. It takes 12-bit complex
samples from the tuner's digital front end at 128/7 MS/s and delivers equalized data
cells with a channel-state weight on an AXI4-Stream master. Preamble symbols leave as raw
FFT cells for an L1 decoder outside the block. Configuration, status and the S0 table are
reached through an APB4 slave, and one level interrupt reports events.

The block runs on one clock, ``clk``, at 512/7 MHz (73.143 MHz). That is eight times the
64/7 MHz elementary rate of the 8 MHz channel, so an input sample arrives every four clocks
and an elementary sample every eight (every 10 2/3 clocks in the 6 MHz mode). APB4 runs on
the same clock, so the block has a single clock domain.

::

   in_*  -> [2 front end] -> [3 time sync] -> [4 FFT] -> [8 estimator] -> [9 equalizer] -> [11 formatter] -> m_axis_*
            DC, IQ, AGC,     correlator,      3 buffers    ^   LS pilots,     reciprocal,      elastic buffer,
            NCO, Farrow      framing          probe, drain |   interpolation  weights         output register
                                                 |         |
                                            [6 probe pass, release] <- [5 pilot generator] <- S0 table
   APB4, irq <-> [1 registers and sequencer]

The units and their status in this release are listed in the README. The main path runs
at one cell per clock after the FFT, so a symbol of 3,600 span cells drains in about a
ninth of a symbol period.

The following table gives the timing figures that the rest of this document uses.

=============================== ================ ================ ================
Quantity                        8 MHz, GI 1/64   8 MHz, GI 1/128  6 MHz, GI 1/64
=============================== ================ ================ ================
Input sample interval           4 clocks         4 clocks         4 clocks
Elementary sample interval      8 clocks         8 clocks         10 2/3 clocks
Guard Ng (elementary samples)   64               32               64
Symbol                          33,280 clocks    33,024 clocks    44,373 clocks
FFT transform (fftu_basic)      6,201 clocks     6,201 clocks     6,201 clocks
Scattered-pilot spacing Dx·Dy   48 carriers      96 carriers      48 carriers
Output cells per symbol         at most 3,408    at most 3,408    at most 3,408
=============================== ================ ================ ================

Ports
-----

All ports are synchronous to ``clk``. The following table lists them.

================= ====== ===== ===========================================================
Port              Dir    Width Description
================= ====== ===== ===========================================================
clk               in     1     Clock, 73.143 MHz
rst_n             in     1     Hard reset, active low, synchronous
paddr             in     16    APB4 byte address
psel              in     1     APB4 select
penable           in     1     APB4 enable
pwrite            in     1     APB4 write
pwdata            in     32    APB4 write data
pstrb             in     4     APB4 write strobes
pprot             in     3     APB4 protection, ignored
prdata            out    32    APB4 read data
pready            out    1     APB4 ready
pslverr           out    1     APB4 error
in_valid          in     1     Input sample strobe, at most one in any 4 clocks
in_i              in     12    Input sample, in-phase, two's complement
in_q              in     12    Input sample, quadrature, two's complement
inst_id           in     4     Instance-ID strap, read in the status registers
irq               out    1     Interrupt, level, active high
m_axis_tvalid     out    1     AXI4-Stream valid
m_axis_tready     in     1     AXI4-Stream ready
m_axis_tdata      out    32    Cell: [15:0] I, [31:16] Q, two's complement
m_axis_tuser      out    48    Cell tags, see `Cell stream`_
m_axis_tlast      out    1     Last cell of a symbol
================= ====== ===== ===========================================================

The ``inst_id`` strap must be static while ``rst_n`` is high.

Sample input
------------

A sample is taken on every clock edge with ``in_valid`` high. The input is never stalled.
The tuner's digital front end must deliver the tuning window channel-filtered: content that
would alias into the processing span after resampling to the elementary rate must be at
least 60 dB below the wanted signal, because the Farrow resampler is an interpolator and
not a decimation filter. The window centre carrier ``window_start + 1704`` is expected at
0 Hz, up to the carrier offset that the NCO removes.

A strobe less than four clocks after the previous accepted strobe is dropped. The input-rate
error bit in the status register is set, the input-rate error counter counts it and the
``INPUT_RATE`` interrupt event is raised. Samples presented while the datapath is in reset
(section `Reset scopes`_) are ignored.

Cell stream
-----------

Tags
~~~~

Every beat carries one cell and its tags. The following table defines the fields.

=================== ======== ============================================================
Field               Bits     Content
=================== ======== ============================================================
m_axis_tdata[15:0]  16       I, two's complement
m_axis_tdata[31:16] 16       Q, two's complement
m_axis_tuser[7:0]   8        Channel-state weight (data cells) or FFT exponent (preamble)
m_axis_tuser[27:8]  20       Absolute carrier index k
m_axis_tuser[43:28] 16       Symbol count, the symbol's sequence number modulo 2^16
m_axis_tuser[44]    1        Preamble flag
m_axis_tuser[47:45] 3        Zero
m_axis_tlast        1        Asserted on the last cell of a symbol
=================== ======== ============================================================

The sequence number counts every symbol framed for the FFT from 0 after the datapath reset
ends, and from 0 again after a restart in automatic mode (section `Automatic
acquisition`_). A symbol dropped by an overrun therefore shows as a gap in the symbol count.

Data symbols
~~~~~~~~~~~~

A data symbol leaves as its data cells only: pilot, reserved, notched, out-of-signal and
span-margin cells are dropped. Cells leave in ascending carrier order. The number of cells
of a data symbol equals the number of ``DATA`` cells defined in section `Cell classes of data symbols`_. A
data symbol with no data cell leaves nothing.

A data cell is the zero-forcing estimate Y·conj(H)/abs(H)^2, scaled so that a unit-power
constellation maps to 2^11 (a cell of value +1.0 reads 2048), rounded half away from zero
and saturated to the 16-bit range. The weight is the post-equalization signal-to-noise
ratio abs(H)^2/sigma^2 of the cell in quarter-dB steps, where sigma^2 is the noise variance
of the cell's carrier group of 48 span carriers. It saturates at 0 and 255 (63.75 dB). The
exact approximation is given in the equalizer's datapath section. A cell whose channel
estimate is zero leaves as zero with weight 0, and every cell of a data symbol that has no
noise measurement yet has weight 0 (an erasure). The estimator's datapath section states
when this happens, which is for the first cells of the first data symbol after a datapath
reset. The data cells at the carrier held near tuner 0 Hz, and at the carrier on the other
side of 0 Hz when the held carrier lies 1/128 carrier or more from it, are also erased until
the DC reports of the held pilot apply (channel estimator datapath, Held data cell), which
can happen in any window with a held carrier. A valid data cell is a data cell that leaves with a nonzero weight. Every valid data
cell is held to the clean-signal MER target of at least 45 dB from the first emitted data
symbol on.

Where the DC loop of the front end runs and no carrier near tuner 0 Hz is held, the data
cells of a zone of carriers around 0 Hz also leave with weight 0, because the estimate of the
tuner DC cannot be told from the data carriers there. In a window with a held carrier the
same holds at an offset that is not a whole number of carriers until the first DC report of
the run applies. At a whole number of carriers of offset
the zone is the carrier at 0 Hz alone. At other offsets its half-width starts at up to 63
carriers in the first symbols of a run and shrinks as the loop has seen more symbols, to 4
carriers at half a carrier of offset once its gears have ended at the reset value of
``DC_SHIFT``. The front-end and estimator datapath sections give the rule.

Preamble symbols
~~~~~~~~~~~~~~~~

A preamble symbol leaves as all 3,408 cells of the tuning window, unequalized, with the
preamble flag set. TDATA holds the 18-bit FFT mantissa shifted right by two, rounded half
away from zero. The weight field holds the symbol's FFT block exponent, so an L1 decoder can
restore a common scale between symbols.

Order
~~~~~

Data symbols always leave in the order of their sequence numbers, and the cells of two
symbols never interleave. In frequency-only estimation a preamble leaves in its own place in
that order. In two-dimensional estimation a preamble leaves ahead of the data symbols still
held (up to three, from this or earlier frames), because those wait for the pilots of the
following data symbols. The symbol count and the preamble flag identify every symbol in both cases.

Backpressure
~~~~~~~~~~~~

``m_axis_tready`` may be held low for any time. The formatter's elastic buffer holds 4,096
cells, more than a symbol, and a further symbol waits in its FFT result buffer. One symbol
period of ``m_axis_tready`` low is therefore ridden out without loss, as is ``m_axis_tready``
low on 80% of cycles. This holds in the estimator's two-dimensional mode as well, because a
break of its symbol timeline releases no more than one held symbol per arriving symbol.
Longer stalls end in an FFT overrun (section `Errors and events`_).

Carrier geometry
----------------

Span and bin mapping
~~~~~~~~~~~~~~~~~~~~

The tuning window is 3,408 carriers (KL1) starting at the absolute carrier ``WINDOW_START``.
The processing span adds a margin of 96 carriers on each side, so span index s = 0 to 3599
is absolute carrier k = WINDOW_START - 96 + s. The window centre carrier WINDOW_START + 1704
is at 0 Hz, so span index s is FFT bin (s - 1800) mod 4096. The FFT is the forward transform
X[m] = sum over n of x[n]·exp(-j·2·pi·m·n/4096) over the 4,096 useful samples in time
order. The span margin gives the channel estimator pilots beyond the window edges.

Pilot reference sequence
~~~~~~~~~~~~~~~~~~~~~~~~

The pilot reference r_k of the reference chapter's (21.47) is decided as follows. The
sequence w_i is generated by x^10 + x^3 + 1 with the recurrence w_n = w_(n-7) xor
w_(n-10) from ten ones, which gives the listed start 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0.
The sequence w'_n is generated by x^11 + x^2 + 1 with w'_n = w'_(n-9) xor w'_(n-11) from
eleven ones, which gives the listed start of eleven ones followed by 0, 0. Then

* w^P_k = w'_(k mod 2047) xor w_i with i = (k mod KL1)/6,
* r_k = w^P_k when k mod KL1 = 0, and r_k = r_(k-6) xor w^P_k otherwise.

The chain runs over the carriers that are multiples of D_P = 6 and restarts at every
multiple of KL1. A pilot on a carrier that is not a multiple of 6 (an edge pilot beside an
arbitrary notch border) uses r of the multiple of 6 below it. Every pilot of a data symbol
is real, +7/3 for r_k = 0 and -7/3 for r_k = 1.

Cell classes of data symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each span carrier of a data symbol gets exactly one class, the first of the following that
applies.

============ ==================================================================================
Class        Rule
============ ==================================================================================
MARGIN       s < 96 or s > 3503 (outside the tuning window)
NULL         k < KMIN, k > KMAX, or START <= k <= STOP of an enabled notch
EDGE         k = KMIN, k = KMAX, k = START - 1 or k = STOP + 1 of an enabled notch
CP           k mod KL1 is in table 21.63
SP           k mod (Dx·Dy) = Dx·(l mod Dy) by (21.48), Dx = 12 at GI 1/64 and 24 at GI 1/128, Dy = 4
RESERVED     reserved-cell enable latched for the symbol and S0 bit (k mod 27264) - Dx·(l mod 4) set, by (21.49)
DATA         every other carrier
============ ==================================================================================

The border of the tuning window carries no pilot of its own when the signal continues past
it. A notch is given by its first and last nulled carrier. Notches may overlap. A notch is
enabled when its NOTCH_ENABLE bit is set and its first carrier is not above its last, so a
reversed notch nulls nothing and makes no edge pilot (register section `Configuration
fields`_).

S0 table
~~~~~~~~

S0 is a bitmap of 27,264 entries (8·KL1) held in 852 words of 32 bits. Bit b of word w
is entry 32·w + b. The table is undefined after reset and is used only while the
reserved-cell enable is set. The enable is latched into each symbol's descriptor when the
symbol is released to the drain, so a symbol's classes never change while it is in the
block. A carrier with k mod 27264 below Dx·(l mod 4) has a negative entry, which lies in no
S0, and is therefore not reserved. The entry does not wrap to the top of the table.

Scattered-pilot phase check
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every symbol that the preamble vote calls a data symbol is checked before release: the
probe pass finds the strongest of the Dy candidate scattered-pilot combs. When two
consecutive data symbols show the same mismatch against the counted l mod Dy, l is corrected
and the second symbol is released with the flush flag. In automatic mode every preamble
also starts a new measurement, so the first data symbol after it whose comb is decided takes
l mod Dy from its own comb. A data symbol misjudged as a preamble therefore costs no other
symbol, and a missed preamble damages at most the one data symbol that follows it. The exact
rule is in the acquisition section of `Datapath arithmetic`_.

Reset scopes
------------

The block has two reset scopes.

============================ ================================================================
Scope                        Effect
============================ ================================================================
Hard reset (``rst_n`` low)   Every register, counter and state machine, the APB slave and the
                             AXI4-Stream output register. The S0 table keeps undefined contents.
Datapath reset               Units 2 to 11 and the lock state. Registers, counters, the S0
                             table, the APB slave and the AXI4-Stream output register keep
                             their state.
============================ ================================================================

The datapath reset is asserted during the hard reset, for 4 clocks after a 1 is written to
``CTRL.SOFT_RESET`` (a self-clearing bit), and whenever ``CTRL.ENABLE`` is 0. Symbols in
flight are discarded, not flushed. The sequence number, the sample count of the manual
timing and l restart when the datapath reset ends.

The units take the datapath reset from a register, which follows ``rst_n`` by one clock
(section `Datapath reset`_), so they are reset from the second clock edge at which ``rst_n``
is low. ``rst_n`` must therefore be held low for at least 2 clocks.

No port accepts a transfer while the logic behind it is in reset. During the hard reset
``pready`` and ``m_axis_tvalid`` are low and input samples are ignored. During the datapath
reset input samples are ignored, the APB slave works normally, and an APB access in flight
when the soft reset is written completes normally.

Output register and soft reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AXI4-Stream output register is outside the datapath reset. A beat that is presented when
the datapath reset starts stays valid with its payload until it is taken, and the register
then stays idle until the datapath delivers a new cell. The rest of the symbol in flight is
cut: its remaining cells never leave and no TLAST is sent for it. The next beat starts a new
symbol, whose symbol count restarts from 0, so the cut shows in the indices. ``m_axis_tvalid``
is therefore never withdrawn by a soft reset.

Configuration timing
--------------------

Register fields are either static or dynamic. Static fields are copied to the units only
while the datapath is in reset, so a write while the datapath runs is stored and read back at
once but takes effect at the next enable. Dynamic fields reach the units at once, and each unit
applies them at the next symbol boundary where a mid-symbol change would matter. The register
map marks every field. The static fields are the channel mode, the guard selection, the
estimator mode, the manual acquisition mode, the window, KMIN, KMAX, the notches, the manual
timing offset and the measurement settings (MER_CTRL, MEAS_CTRL and ECHO_CTRL). A CTRL
write that sets ENABLE together with new static fields applies the new fields.

The reserved-cell enable is dynamic and is latched per symbol at release. S0 words can be
written only while the reserved-cell enable is 0 and the datapath is in reset; any other S0
write gets PSLVERR and has no effect. ``STATUS.S0_FREE`` shows when the table can be written.
This keeps a released symbol from meeting a partly rewritten table, because the class streams
of a symbol read S0 after its release, up to three symbols later in two-dimensional mode.

Manual acquisition
~~~~~~~~~~~~~~~~~~

In manual mode (``CTRL.MANUAL``) every loop is held at its register value: the guard from
``CTRL.GI128``, the NCO word, the Farrow step and the filter class from their registers, and l
mod Dy from ``MAN_LMOD``. Elementary samples are counted from 0 at the first elementary sample
after the datapath reset ends, and the useful part of symbol n starts at elementary sample
``MAN_TIMING`` + n·(4096 + Ng). The first data symbol gets l = ``MAN_LMOD``. Each further data
symbol increments l, and l restarts at 0 after a preamble.

The AGC follows the input level at ``AGC_SHIFT`` when the preset gain meets the target within
about ±1 dB over the first 1024 elementary samples. Otherwise it runs its fast gears up to
elementary sample 5120, and the symbols whose useful part starts before that sample are
dropped (section Release and drop below). At the register reset values this acquires a complex
input RMS of 64 to 1024 LSBs.

Automatic acquisition
---------------------

In automatic mode (``CTRL.MANUAL`` = 0) the sequencer walks the states of the register
section `Sequencer`_ from AGC to LOCKED. The front end, time synchronizer, acquisition unit
and tracking loops measure, and the sequencer decides when each result is applied and
which symbols reach the output. Every decision is taken at a point defined in samples, so
the sample-level model reproduces the walk, the corrections and the released symbols bit
for bit. Clock latencies are only bounded (section `Latency bounds`_).

Action points
~~~~~~~~~~~~~

Elementary samples are numbered n = 0, 1, ... from the first one after the datapath reset
or after a restart. Input samples are numbered j in the same way. The framer reports the
boundary of every framed symbol, which is its first guard sample, and the symbol's
sequence number s counts framed symbols from 0 after the reset or restart. The boundary of
symbol s is written b_s.

Before framing starts, time is counted in periods of Ns elementary samples, where
Ns = 4096 + Ng with Ng = 32 when ``CTRL.GI128`` is set and 64 otherwise. Period p holds the
samples p·Ns to (p + 1)·Ns - 1, counted from the start of the run. A period tick is the first
sample of a period other than period 0.

An action point is an elementary sample n that is a boundary or a period tick. Only the
reports of framed symbols are boundaries here. The sequencer counts its own period ticks,
which continue after framing starts, whereas the framer's period marks stop then. The
sequencer acts one clock after the strobe of that sample on ``elementary.valid``, which is
the clock of the framer's ``loop.boundary`` pulse. A change of the NCO word or a restart
requested at sample n takes effect in the front end from input sample
J = floor(p_n) + NCO_LEAD, where p_n is the Farrow position of sample n and NCO_LEAD is the
front end's constant. A Farrow step change takes effect from elementary sample n.

A result measured on the probe pass of symbol s is applied at b_(s+2). The sequencer and
the loops sample the results at every boundary, and at b_k the results of exactly the
symbols up to k - 2 that reached the probe pass are present (section `Latency bounds`_).
This holds for the integer offset, the lock detectors and every state decision below.

Offsets and loops
~~~~~~~~~~~~~~~~~

In automatic mode the NCO word is the sum of three terms, each converted to the word by
the front end.

* The fractional offset is the ``frac_cfo`` of the window result on which the time
  synchronizer acquired the guard. It is part of the word from b_0 on.
* The integer offset ``ACQ_STAT.INT_CFO`` is part of the word from the first boundary at
  which ``ACQ_STAT.INT_VALID`` is set, which is b_(s+2) for the confirming symbol s.
* The carrier loop's terms, which the tracking loop updates on the decisions of symbols made
  while ``LOOPS_OPEN`` is 0 (tracking loop section). They are 0 before.

``LOOPS_OPEN`` is set in every state up to FRAME and cleared at the first boundary after
FRAME is entered, b_(F+1), unless that boundary restarts the block. The loops therefore
update on the data symbols from F on, which are framed with the integer offset in the word,
and the walk, the clock reference and the fast update of the clock loop run while the frame
detector counts its first symbols. Symbol F - 1 is framed before the integer offset applies,
so its pilots are not used.

Both offsets are in carriers, in the sense of ``TS_CFO.FRAC_CFO`` (the shift that removes
the offset). The Farrow step is the nominal step plus the clock loop's correction, which is
0 while ``LOOPS_OPEN`` is 1. In manual mode the NCO word and the Farrow step are the
register values, as in section `Manual acquisition`_.

``LOOPS_OPEN`` changes only at boundaries, and the probe pass of symbol s lies between
b_(s+1) and b_(s+2), so whether a decision updates the loops is defined by s alone.

States
~~~~~~

The following table gives, for each state, what is measured, what advances the state and
when it times out. A state is entered at an action point and counts the action points of
its own kind after the entry. At each of them the advance condition is checked first. If
it fails, the count grows by one, and when it reaches the state's timeout the block
restarts. A timeout of 0 never expires.

======= ============================= ================================== ======================
State   Measured                      Advance at an action point         Timeout, counted in
======= ============================= ================================== ======================
AGC     AGC settling                  Period tick at which the last      TIMEOUT_A.AGC periods
                                      finished 1024-sample AGC block
                                      was settled, to TIMING
TIMING  Guard, timing, fractional     First boundary, to CFO             TIMEOUT_A.TIMING
        offset                                                           periods
CFO     Integer offset search on      Boundary with INT_VALID set, to    TIMEOUT_A.CFO
        every symbol                  FRAME                              boundaries
FRAME   Preamble vote, comb check,    Boundary with the frame lock set,  TIMEOUT_B.FRAME
        l mod Dy, loop pull-in from   to PULLIN                          boundaries
        b_(F+1)
PULLIN  Loop pull-in                  Boundary b_k with k >= P + 2, the  TIMEOUT_A.PULLIN
                                      timing lock and LOOP_STAT.SETTLED  boundaries
                                      set, to FILL
FILL    Estimator fill                Boundary b_k with k >= L + 4 and   TIMEOUT_B.FILL
                                      all three locks set, to LOCKED.    boundaries
                                      Otherwise a boundary with the
                                      timing or frame lock cleared
                                      restarts (LOCK_LOST)
LOCKED  Lock detectors                None. A boundary with a lock       none
                                      cleared restarts (LOCK_LOST)
======= ============================= ================================== ======================

P and L are the sequence numbers of the boundaries at which PULLIN and FILL were entered.
Symbols are drained from FILL on, so FILL restarts on a lost timing or frame lock as LOCKED
does, and a loss of lock is checked before the state's timeout count.
A period tick and a boundary on the same sample in TIMING count as the boundary. Boundaries
seen in AGC are ignored, and period ticks are ignored from CFO on. The AGC settle flag is the
one decided by the last block of 1024 front-end outputs that ended at or before the last
sample of the period.

The time synchronizer and framer run from the start in every state. When the guard is
already found during AGC, framing starts then, and TIMING ends at its first boundary. The
fractional offset still applies from b_0.

Integer offset
~~~~~~~~~~~~~~

The acquisition unit searches every symbol that reaches the probe pass in automatic mode
until the integer offset is confirmed. It tests the 101 hypotheses of -50 to +50 carriers by
continual-pilot power against the bins two carriers away, one vote per pilot and
hypothesis, and decides one hypothesis or none per symbol. The offset is confirmed when
two symbols with consecutive sequence numbers decide the same hypothesis. It then holds
until the next restart and the search stops. An offset of 51 carriers or more, or a
signal-free input, is never decided and the CFO state times out. The exact rules are in
the acquisition datapath section.

Release and drop
~~~~~~~~~~~~~~~~

Every symbol gets its probe pass. The acquisition unit then releases it to the drain or
drops it whole. A dropped symbol is not drained, never reaches the estimator and is never
emitted.

In manual mode every symbol is judged and counted. Symbol s is dropped when the front end
reports that the AGC gears run in the datapath run (``agc_geared``, front-end section, AGC)
and its useful part starts before elementary sample 5120, that is when
``MAN_TIMING`` + s·(4096 + Ng) < 5120. Every other symbol is drained. A dropped symbol
advances l as a drained one does, and it raises no PREAMBLE event. At most symbols 0 and 1
are dropped, and the drop never sets the flush flag. Software reads the flag in
``FE_AGC_STAT.AGC_GEARED``.

In automatic mode two points of the sequence decide the outcome:

* the judging point F, where b_F is the boundary at which FRAME is entered, and
* the release point R = L + ``TIMEOUT_B.HOLD``, where b_L is the boundary at which FILL
  is entered.

L is the first boundary from P + 2 on at which the timing lock and the tracking loop's
pull-in flag ``LOOP_STAT.SETTLED`` are set. The flag is set by the update of a symbol s,
whose post applies from b_(s+2), and like the lock detectors it is sampled at a boundary,
so s <= L - 2. Every symbol from L on is therefore framed with the rate of the clock loop's
settling update in the Farrow step and a carrier word whose residual phase step the carrier
loop has measured within ``SETTLE_STEP`` (tracking loop section, Pull-in flag). The
frequency lock is not needed here, because the flag bounds the same phase step eight times
more tightly, but it is needed for LOCKED. The symbols from F to L - 1 are framed while the
loops are still open or pulling in, so they are judged but held back from the output.

The following table gives the outcome for symbol s of a run, read from the first row that
applies. Sequence numbers are compared as in the drop rule of the acquisition datapath
section. A symbol that is judged goes to the lock detectors, and a symbol that is counted
updates l, the remembered comb mismatch and the last sequence number.

===================================== ======= ======================== =======
Symbol s                              Judged  Counted                  Drained
===================================== ======= ======================== =======
Framed before the last restart        no      no                       no
FRAME not entered, or s < F           no      yes, sets the remeasure  no
                                              flag
FILL not entered, or s < R            yes     yes                      no
Ratio of s below ``ACQ_THRESH.GUARD`` yes     yes, sets the remeasure  no
                                              flag
Any other                             yes     yes                      yes
===================================== ======= ======================== =======

Thus nothing is drained in AGC, TIMING, CFO, FRAME and PULLIN. A symbol held back between
F and R is counted exactly like a drained symbol, so the frame detector sees the same l as
if it had been drained.

The ratio of s is the correlation ratio that the time synchronizer reports for the symbol
(section `Lock detectors`_), so a symbol is dropped for its ratio exactly when the timing
detector judges it bad. A symbol without a ratio is drained. The rule holds in FILL and
LOCKED whatever the lock flags. It is there because a window that has lost the signal, or
that frames at the old position after a timing jump, gives ratios near 0 at once, whereas
the detectors need ``LOCK_THRESH.LOSS_COUNT`` bad symbols to unlock. Such a symbol is often
voted a data symbol with l counted from a run of preamble votes on noise, and its cells
are not the data cells of any sent symbol.

A drained symbol carries the flush flag when it is the first one after the reset or a
restart, when the symbol before it in the sequence was dropped or is missing, or when its
l is corrected. The first symbol drained at R therefore always carries it.

Frame phase
~~~~~~~~~~~

The comb check of the acquisition datapath section runs on every data symbol. In
automatic mode l mod Dy is measured again after every symbol whose row in the table of
the release and drop section sets the remeasure flag, after every preamble and after every
gap in the sequence numbers. The first data symbol after such an event whose comb is
decided then takes l mod Dy from its comb at once, without a second symbol. Before that, l is counted over
the gap as if the missing symbols were data symbols. Because every symbol before F is
dropped, the first decided data symbol from F on sets the frame phase. A data symbol held back
between F and R is not such an event, whereas a symbol dropped for its ratio is. Later mismatches
need the two-symbol confirmation as before.

Lock detectors
~~~~~~~~~~~~~~

Three detectors judge each symbol that the table of the release and drop section marks as
judged, preamble or data, whether it is drained or not. Every other symbol and a symbol
whose input is missing are skipped. Each symbol is good, bad or
neutral for each detector, as given in the following table.

========= ====================================== =========================== ==============
Detector  Input                                  Good                        Neutral
========= ====================================== =========================== ==============
Timing    Correlation ratio R at the framed      R >= ACQ_THRESH.GUARD       No ratio for
          position of the symbol, from the time                              the symbol
          synchronizer, preambles included
Frequency Phase error e of a data symbol, the    abs(e) <= LOCK_THRESH.LOCK  A preamble, no
          CPE less the previous judged data                                  CPE, or no
          symbol's CPE and the window's phase                                earlier data
          step per elapsed symbol                                            symbol with a
                                                                             CPE
Frame     Comb of a data symbol against the      Comb decided and equal to   Comb undecided,
          symbol's l mod Dy, or the preamble     l mod Dy                    or a preamble
          run of a preamble                                                  with a run of
                                                                             at most 16
========= ====================================== =========================== ==============

The ratio of a symbol is R as in the time synchronizer's correlation ratio, formed from M
and E of the found guard at the last useful sample of the symbol. The time synchronizer
reports it for every framed symbol with the symbol's sequence number, and the top level
passes it to the lock detectors on ``cpd_lock_if``.

The preamble run of a preamble is the number of judged preambles since the last judged
data symbol, or since the reset or restart, this one included. A preamble is bad for the
frame detector when its run exceeds 16. The DVB-C2 reference chapter (frame structure) says
only that a preamble has one or more symbols, so 16 is a design value chosen well above the
preamble length of the signals this block is made for. A real preamble then stays below it
even when the data symbols next to it are voted preambles as well, and a signal whose
preamble is longer than 16 symbols loses the frame lock. A window that has lost the signal, or
that frames at the old position after a timing jump, sees no continual pilots and votes
every symbol a preamble. The timing detector then sees the ratio fall below the threshold
and unlocks after LOSS_COUNT symbols, and the frame detector unlocks after 16 + LOSS_COUNT
preambles even if the ratio stays high.

Every symbol that is neither good nor neutral is bad. A detector locks after
LOCK_THRESH.LOCK_COUNT consecutive good symbols and unlocks after
LOCK_THRESH.LOSS_COUNT consecutive bad symbols. Neutral symbols do not break a run. A count
field of 0 acts as 1. The phase error is

.. math::

   e = (c_s - c_p - (s - p) \cdot \epsilon) \;\mathrm{mod}\; 2^{16}, \qquad
   \epsilon = (-16 \cdot (\texttt{WINDOW\_START} + 1704) \cdot N_g) \;\mathrm{mod}\; 2^{16}

read as a signed phase in turns · 2^16, where c_s and c_p are the CPEs of the symbol and of
the previous judged data symbol with a CPE, s and p their sequence numbers modulo 2^16 and
Ng the guard of symbol s. The detectors, their good and bad runs, the preamble run and the
reference CPE clear at the reset and at every restart. They drive ``STATUS.TIMING_LOCK``,
``STATUS.FREQ_LOCK`` and ``STATUS.FRAME_LOCK``, and ``LOCK_STAT.PHASE_ERROR`` shows the last
phase error judged. The lock flags of LOOP_STAT come from the tracking loop and are not used
by the sequencer (register section `Lock indications`_).
After LOCKED is entered, every symbol that the frequency detector judges must have
abs(e) <= LOCK_THRESH.LOCK. A bound assertion checks this in every top-level test that
locks. Only a gap or a jump of the signal that breaks the lock is exempt, from its first
input sample to the restart that it causes, and such a test fails if no restart follows.

Restart
~~~~~~~

A timeout or a loss of lock restarts the block at its action point, the elementary sample
e_r. ``cfg_bus.restart`` pulses one clock after the action clock with e_r on
``cfg_bus.restart_index``, and the sequencer enters AGC with ``LOOPS_OPEN`` set in the same
clock. The acquisition state, the lock detectors and the sequencer's counts start again
at this pulse. The pulse is also the front end's restart request. The front end emits no
further elementary sample from the old run and starts again as after the datapath reset
with input sample J_r = floor(p_(e_r)) + NCO_LEAD, which becomes its sample j = 0, and the
time synchronizer and tracking loop restart with it (front-end section). The model can
therefore run a fresh receiver from input sample J_r.

The FFT engine, pilot generator, estimator, equalizer and formatter keep running. A symbol
that was released before the restart is drained and emitted. A symbol framed before the
restart that reaches the probe pass afterwards is dropped, and a symbol cut in its useful
part is abandoned by the FFT engine. The first symbol drained after the restart carries
the flush flag, so the estimator flushes. Registers, counters, IRQ_STATUS and the S0 table
keep their state.

The symbols that the estimator holds in two-dimensional mode are flushed at the restart and
do not wait for the next run. The last symbol that can be drained before a restart at b_k is
symbol k - 2, because the pass of k - 1 ends after the restart and drops it as a
symbol of the old run. Before FILL nothing is drained. The acquisition unit
shows on ``cpd_cfg_if`` the sequence number of the last symbol released without a drop
(``released_seq``) and whether there has been one since the datapath reset
(``released_any``). The estimator samples both with the ``restart`` pulse. When
``released_any`` is set, it flushes its held symbols as soon as the symbol ``released_seq``
has arrived, or at once when it has already arrived. Otherwise it holds nothing and does
nothing. The flushed symbols carry exactly the values that a flush by the first symbol of
the next run would give them, because no symbol arrives in between, so only the time at
which they leave is changed.

Events and status
~~~~~~~~~~~~~~~~~

``STATUS.SEQ_STATE`` shows the new state from the clock after the action clock, and the
sequencer's events pulse in the same clock, so IRQ_STATUS shows them one clock later. The
following table lists what software sees at each transition.

========================= ============= =========== =================================
Transition                SEQ_STATE     LOOPS_OPEN  Event
========================= ============= =========== =================================
Datapath runs             AGC           1           none
AGC to TIMING             TIMING        1           none
Guard acquired            unchanged     unchanged   GUARD (time synchronizer)
TIMING to CFO             CFO           1           none
CFO to FRAME              FRAME         1           none
First boundary in FRAME   unchanged     0           none
FRAME to PULLIN           PULLIN        0           none
PULLIN to FILL            FILL          0           none
FILL to LOCKED            LOCKED        0           LOCK
Timeout in any state      AGC           1           TIMEOUT
Loss of lock from FILL on AGC           1           LOCK_LOST
========================= ============= =========== =================================

The sequencer's events have no counter. In manual mode the sequencer enters LOCKED when
the datapath runs and raises no event.

Sequencer signals
~~~~~~~~~~~~~~~~~

The sequencer drives the following signals on ``cpd_cfg_if`` besides ``seq_state`` and
``loops_open``.

==================== ======== ================================================================
Signal               Width    Meaning
==================== ======== ================================================================
``restart``          1        One-clock pulse, one clock after the action clock of a restart
``restart_index``    32       Elementary index of the restart's action sample, valid with
                              ``restart``, for the front end's restart request
``run_framed``       1        A symbol has been framed since the reset or the last restart
``release_open``     1        FRAME or a later state has been entered since the last restart
``release_from``     16       Sequence number F of the boundary at which FRAME was entered
``drain_open``       1        FILL or LOCKED has been entered since the last restart
``drain_from``       16       Release point R = L + ``TIMEOUT_B.HOLD``, modulo 2^16
==================== ======== ================================================================

The acquisition unit drives two more signals on ``cpd_cfg_if`` for the estimator's flush at a
restart. Neither is cleared by a restart.

==================== ======== ================================================================
Signal               Width    Meaning
==================== ======== ================================================================
``released_seq``     16       ``seq`` of the last symbol released without a drop, 0 after the
                              datapath reset
``released_any``     1        A symbol has been released without a drop since the datapath
                              reset
==================== ======== ================================================================

The lock detectors report ``lock_status`` (the three lock flags and the last phase error)
on the same interface. ``release_bus.drop`` marks a release that the FFT engine frees
without draining, and ``release_bus.stale`` a dropped release of a symbol framed before the
last restart.

Latency bounds
~~~~~~~~~~~~~~

The rule that b_k sees exactly the results of the symbols up to k - 2 needs two bounds.
The probe pass of symbol s ends after b_(s+1), because the transform alone takes 6,195
clocks and b_(s+1) follows the last useful sample of s by Ng elementary samples (at most
683 clocks). The probe pass of s, including the integer search, must end within 16,000
clocks of the last useful sample of s, which is less than one symbol at the fastest
elementary rate of one sample in 4 clocks. With a search the pass takes at most 3,794
clocks after the transform. The correlation ratio of a symbol must reach the lock detectors
before its probe pass ends, and NCO_LEAD must be small enough that input J of a boundary
precedes the first input sample that the Farrow uses for the symbol's useful part.

The drain decision of symbol s uses the same ratio, so it must also be present at the
decision, which is formed at the end of the probe pass. The time synchronizer reports the
ratio 43 clocks after the strobe of elementary sample L_s + 2, where L_s is the last useful
sample of s. At the nominal rate of one elementary sample in 8 clocks that is about 60 clocks
after the strobe of L_s, whereas the decision comes at least 6,195 + 137 + ``CPE_WAIT``
(6,396) clocks after it. A ratio that has not arrived by the decision, which happens only
when the input stops within the last useful samples, counts as missing.

Verification
~~~~~~~~~~~~

``seq_walk`` (``dv/regs``) runs the register file with forced unit status through
678,000 elementary samples from ``dv/regs/seq_model.py``, which gives the expected state,
loop and release outputs, restart and events after every sample from the rules above. The
scenarios are the whole walk to LOCKED and its loss, a timeout in each of the six states,
timeouts of 0, boundaries in AGC, a boundary on a period tick, and 60 random segments. Each
scenario writes a random ``TIMEOUT_B.HOLD``, and the testbench follows ``drain_open`` and
``drain_from`` from the expected states (R is F plus the boundaries from the FRAME entry to
the FILL entry plus the hold).
Events are read from IRQ_STATUS with the interrupt enabled and cleared, the counters must
stay 0, and STATUS is read from the first cycle after the hard reset, every datapath
reset and every restart. The bound checker ``cpd_regs_chk`` checks the state edges and
the restart. The integer search, the drop rule and the lock detectors are tested in
``dv/acq`` (acquisition datapath section). The walk with the real units is run by the
automatic top-level cases, whose cells are compared beat by beat with the model. Among them
``top_auto_signal_gap`` and ``top_auto_timing_jump`` restart after LOCK_LOST, and
``top_auto_int_m51`` and ``top_auto_int_p51`` after a CFO timeout.

The figures that ``seq_walk`` printed are given in the following table.

=================================================== ===========
Figure                                              Value
=================================================== ===========
Elementary samples (``seq_samples``)                678,179
Restarts, all matched to the model                  19
Samples with ``drain_open`` set, all matched        145,297
TIMEOUT, LOCK and LOCK_LOST events                  15, 5, 4
STATUS reads in the first cycle after a reset       31
=================================================== ===========

Requests that meet
------------------

The following table gives the outcome wherever two requests can meet on one address or
resource.

=============================================== =================================================
Case                                            Outcome
=============================================== =================================================
APB access to S0 and a class-stream read of S0  The class-stream read goes first, unless the APB
                                                access was refused in the previous clock. PREADY
                                                is low for at most 5 clocks.
Write-1-to-clear and a new event on one bit     The event wins: the bit stays set.
Soft reset written during another APB access    APB is one access at a time, so the soft reset
                                                write completes first. Later accesses are served
                                                normally while the datapath is in reset.
Counter clear and a counted event               The clear wins, and the event is not counted.
Static field written while running              Stored, read back, applied at the next enable.
Dynamic field written while running             Applied at the next symbol boundary.
S0 write while enabled or running               PSLVERR, no effect.
Release of a symbol and a change of RC enable   The value sampled in the release cycle is used.
Window read and the update of the same word     The read goes first and returns the word before
                                                the update.
Window read and a measurement evaluation        The evaluation holds for one clock. The read is
                                                answered one clock after its request.
Window read and a datapath reset that starts    The read is not answered and ends with PSLVERR
in its request clock                            and PRDATA 0 after 9 wait states.
=============================================== =================================================

Errors and events
-----------------

Each error case has one defined response, and none hangs the block. The following table
lists them.

========================================== ==========================================================
Case                                       Response
========================================== ==========================================================
Input strobes closer than 4 clocks         Extra sample dropped, sticky bit, counter, INPUT_RATE event
FFT result not drained in time             Incoming symbol dropped whole, counter, sticky bit, OVERRUN event
Acquisition state timeout                  Restart at AGC, TIMEOUT event
Lock lost after lock                       Released symbols complete, restart, LOCK_LOST event
AGC clipping                               Counter, CLIP event
APB access to an unmapped address          PSLVERR, no effect
APB write to a read-only register          PSLVERR, no effect
Read-window access not answered in time    PSLVERR, PRDATA 0
Read-window access in datapath reset       PSLVERR at once, PRDATA 0
Read-window access before the first update PRDATA 0
S0 write while the RC enable is set or     PSLVERR, no effect
the datapath runs
Soft reset in mid-symbol                   Presented beat completes, the rest of the symbol is cut
========================================== ==========================================================

.. include:: registers.rst

Datapath arithmetic
-------------------

Each unit on the main path is defined bit-true below. Values are two's complement unless
stated, "round" is round half up (add half an LSB, then truncate towards minus infinity) unless
a section says otherwise, and "saturate" clamps to the target range.

.. include:: datapath/fe.rst
.. include:: datapath/ts.rst
.. include:: datapath/fft.rst
.. include:: datapath/pilot.rst
.. include:: datapath/acq.rst
.. include:: datapath/loop.rst
.. include:: datapath/est.rst
.. include:: datapath/eq.rst
.. include:: datapath/meas.rst
.. include:: datapath/fmt.rst
