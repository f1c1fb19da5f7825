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
FFT transform (fftu_basic)      6,195 clocks     6,195 clocks     6,195 clocks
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
ends. A symbol dropped by an overrun therefore shows as a gap in the symbol count.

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
reset.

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
that order. In two-dimensional estimation a preamble leaves ahead of the last three data
symbols of the frame before it, because those wait for the pilots of the following data
symbols. The symbol count and the preamble flag identify every symbol in both cases.

Backpressure
~~~~~~~~~~~~

``m_axis_tready`` may be held low for any time. The formatter's elastic buffer holds 4,096
cells, more than a symbol, and a further symbol waits in its FFT result buffer. One symbol
period of ``m_axis_tready`` low is therefore ridden out without loss, as is ``m_axis_tready``
low on 80% of cycles. Longer stalls end in an FFT overrun (section `Errors and events`_).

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
RESERVED     reserved-cell enable latched for the symbol and S0 bit ((k mod 27264) - Dx·(l mod 4)) mod 27264 set, by (21.49)
DATA         every other carrier
============ ==================================================================================

The border of the tuning window carries no pilot of its own when the signal continues past
it. A notch is given by its first and last nulled carrier. Notches may overlap.

S0 table
~~~~~~~~

S0 is a bitmap of 27,264 entries (8·KL1) held in 852 words of 32 bits. Bit b of word w
is entry 32·w + b. The table is undefined after reset and is used only while the
reserved-cell enable is set. The enable is latched into each symbol's descriptor when the
symbol is released to the drain, so a symbol's classes never change while it is in the
block.

Scattered-pilot phase check
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every symbol that the preamble vote calls a data symbol is checked before release: the
probe pass finds the strongest of the Dy candidate scattered-pilot combs. When two
consecutive data symbols show the same mismatch against the counted l mod Dy, l is corrected
and the second symbol is released with the flush flag. A data symbol misjudged as a preamble,
or a missed preamble, therefore damages at most the two data symbols that follow it. The
exact rule is in the acquisition section of `Datapath arithmetic`_.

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
timing offset and the measurement group size and QAM order.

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
Lock lost after lock                       Symbols in flight complete, restart, LOCK_LOST event
AGC clipping                               Counter, CLIP event
APB access to an unmapped address          PSLVERR, no effect
APB write to a read-only register          PSLVERR, no effect
Read-window access not answered in time    PSLVERR, PRDATA 0
Read-window access in datapath reset       PSLVERR at once, PRDATA 0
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
.. include:: datapath/fmt.rst

Rules for later units
---------------------

The following rules bind the acquisition, tracking, two-dimensional estimation and
measurement units, which are not in this release.

Carrier loop and the window's phase step
  Each instance mixes its own window to 0 Hz while the guard restarts every carrier's phase
  each symbol, so a window centred on carrier k_c sees a common phase step of -k_c·Ng/4096
  turns per symbol in its CPE. The CPE measured on the continual pilots is used in full to derotate the
  cells, but the carrier loop integrates the CPE less this expected step for every elapsed
  symbol. Otherwise a correctly tuned window would be pulled off by up to a quarter carrier.

Flush soon after a restart
  When the estimator flushes a held symbol and fewer than four consecutive data symbols have
  arrived since the last restart, that symbol is estimated from its own pilots with the
  frequency-only filters on the Dx·Dy grid, never from an incomplete time history.
