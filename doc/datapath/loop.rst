Tracking loop datapath
----------------------

The tracking loop unit measures the common phase error (CPE) of every symbol from the
continual pilots that the probe pass streams on ``cp``. The pilots of a pass are stored in
flops, pilots with outlying power are left out, the kept pilots are summed as phasors after
their reference sign is removed, and a normalized vectoring CORDIC gives the phase of the
sum in turns times 2^16. The CPE is presented on ``loop.cpe`` before the release samples it.
In this release the carrier and clock loops are held open. Every step below is exact integer
arithmetic, and a model that follows it reproduces the CPE bit for bit.

Ports
~~~~~

The ports of ``cpd_loop`` are listed in the following table.

============ ======================== ==========================================================
Port         Modport                  Use
============ ======================== ==========================================================
``clk``      input                    Clock
``rst_n``    input                    Datapath reset, synchronous, active low
``cfg_bus``  ``cpd_cfg_if.loop``      ``loop_status`` and ``loop_events`` out
``cp``       ``cpd_cp_if.loop``       Continual-pilot beats of the probe pass
``loop``     ``cpd_loop_if.loop``     CPE out, NCO word, Farrow step correction and slip out
============ ======================== ==========================================================

Pilot store
~~~~~~~~~~~

A pass opens with a beat that has ``cp.first`` set and closes with the beat that has
``cp.last`` set, which may be the same beat. The store has 32 slots (``NUM_CP`` + 2), one per
beat in arrival order, and beats may arrive on consecutive clocks. A beat beyond the 32nd of
a pass is ignored, and a bound assertion checks that none arrives. A beat without ``first``
while no pass is open is also ignored. It can only follow a reset of this unit alone, which
cuts a pass. ``cp.span`` and ``cp.seq`` are not used.

The next pass must not start before the clock in which ``loop.cpe_valid`` rises for the
previous one, because its beats overwrite the store and share the arctangent. The probe pass
meets this whenever its release wait is at least ``CPE_LATENCY``, since the next transform
is only accepted after the release.

Common phase error
~~~~~~~~~~~~~~~~~~

For the n stored beats j = 0 to n - 1 with 18-bit values (I_j, Q_j) and reference bit r_j,
the CPE is formed in the following steps.

1. The pilot value is v_j = (I_j, Q_j) when r_j = 0 and v_j = (-I_j, -Q_j) when r_j = 1. It
   is 19 bits wide, so -2^17 negates without overflow.
2. The power is P_j = I_j^2 + Q_j^2, exact in 36 bits. The total is S = sum of P_j over all n
   beats, exact in 41 bits.
3. Pilot j is kept when (n + 3)·P_j <= 4·S. This is the rule P_j <= 4·(S - P_j)/(n - 1): a
   pilot is left out when its power exceeds four times the mean power of the other pilots.
   The products are exact (42 and 43 bits). A single pilot is always kept, and at least one
   pilot of any pass is kept.
4. X and Y are the sums of the I and Q parts of v_j over the kept pilots, exact in 24 bits.
   Every kept pilot has weight 1 and every other weight 0.
5. The arctangent below gives the phase of (X, Y), which is the CPE.

With pilots of equal amplitude, an ingress tone that the rule keeps has at most twice their
amplitude, so it moves the CPE by at most asin(2/(n - 1)) radians (11 milliturns for 30
pilots). A stronger tone is left out and moves it only by the loss of one pilot.

Arctangent
~~~~~~~~~~

The phase angle z is held in turns times 2^22 and taken mod 2^22. Shifts to the right are
arithmetic (they round towards minus infinity).

1. If X < 0, negate both parts and start with z = 2^21 (half a turn). Otherwise start with
   z = 0. The folded x is then at least 0.
2. If x and y are both 0, the CPE is 0 and the remaining steps are skipped.
3. Let m be the bitwise OR of x and abs(y), and b the position of its highest set bit
   (0 to 22). Shift x and y left by 22 - b, so the larger of abs(x) and abs(y) lies in
   [2^22, 2^23).
4. For i = 0 to 17: if y >= 0, then x' = x + (y >> i), y' = y - (x >> i) and z' = z + A_i.
   Otherwise x' = x - (y >> i), y' = y + (x >> i) and z' = z - A_i. Both x and y stay
   within 26 signed bits.
5. The CPE is ((z + 32) >> 6) mod 2^16, read as a signed 16-bit phase.

The angle table A_i = round(2^22·atan(2^-i)/(2·pi)) is given in the following table.

===== ======== ===== ======== ===== ======== ===== ======== ===== ========
i     A_i      i     A_i      i     A_i      i     A_i      i     A_i
===== ======== ===== ======== ===== ======== ===== ======== ===== ========
0     524288   4     41667    8     2608     12    163      16    10
1     309505   5     20854    9     1304     13    81       17    5
2     163534   6     10430    10    652      14    41
3     83012    7     5215     11    326      15    20
===== ======== ===== ======== ===== ======== ===== ======== ===== ========

Over 100,000 random vectors with magnitudes from 1 to 2^22.5, the model's result differs from
the exact arctangent by at most 0.61 LSB.

Timing and output
~~~~~~~~~~~~~~~~~

The rejection scan reads four slots per clock into registers, and the products
(n + 3)·P_j are formed from those registers in the next clock. The CORDIC performs two
micro-rotations per clock. The first clock in which ``loop.cpe_valid`` is high comes
17 + ceil(n/4) clocks after the clock of the last beat. ``CPE_LATENCY`` (``cpd_loop_pkg``) is
25, the value for a full store. The steps are listed in the following table.

=============================== ===============
Step                            Clocks
=============================== ===============
Beat capture, power and store   2
Rejection scan                  ceil(n/4)
Power scaling                   1
Keep decision and phasor sum    2
Fold and normalization          2
Micro-rotations                 9
Output register                 1
=============================== ===============

``loop.cpe`` and ``loop.cpe_valid`` then hold until the next pass opens. The first beat of a
pass clears ``loop.cpe_valid`` on the next clock and leaves ``loop.cpe`` unchanged. The value
is held rather than pulsed because the release samples it ``CPE_WAIT`` clocks after the
probe pass ends, and that end comes later for a data symbol, whose scattered-pilot
measurement follows the pilot vote. The release wait starts after the last vote or comb
result, which comes after the last beat, so a ``CPE_WAIT`` of at least ``CPE_LATENCY`` is
enough in every case. The top level sets ``CPE_WAIT`` to 32.

A window without continual pilots gives a pass with no beat. ``loop.cpe_valid`` then stays
low, so the release takes a CPE of 0. The pilot list depends only on static fields, which
change only while the datapath is in reset, and the reset clears ``loop.cpe_valid``. A pass
whose kept pilots sum to zero also gives a CPE of 0, with ``loop.cpe_valid`` set.

Open loops and status
~~~~~~~~~~~~~~~~~~~~~

The carrier and clock loops are held open in this release, so the front end and framer run
from their manual registers. The outputs and status fields are listed in the following table.

============================== ===========================================================
Output                         Value
============================== ===========================================================
``loop.nco_word``              0
``loop.step_corr``             0
``loop.slip_valid``            0
``loop.slip_late``             0
``loop_status.cpe``            CPE of the last pass, 0 after reset, updated with ``loop.cpe``
``loop_status.cfo``            0
``loop_status.sco``            0
``loop_status.carrier_lock``   0
``loop_status.clock_lock``     0
``loop_events``                0
============================== ===========================================================

Carrier and clock loops
~~~~~~~~~~~~~~~~~~~~~~~

Each instance mixes its own window to 0 Hz while the guard restarts the phase of every
carrier, so a correctly tuned window with centre carrier k_c = ``cfg.window_start`` + 1704
sees its CPE move by -k_c·Ng/4096 turns from one symbol to the next. In the units of the CPE
this expected step is e = (-16·k_c·Ng) mod 2^16, with Ng = 64 or 32 from the symbol's guard.
The carrier loop will therefore integrate (c_n - c_p - m·e) mod 2^16, read as a signed
phase, where c_n is the CPE of a data symbol, c_p that of the previous data symbol and m the
number of symbols between them by sequence number. The CPE itself keeps the full measured
value, because it derotates the cells of its own symbol. The clock loop will take the slope
of the same pilot phase differences across carrier index. Both will act at ``loop.boundary``.

The pilot values on ``cp`` are the raw FFT result. Once window slips are enabled, the
window-offset ramp must be removed from them before the sum, as the estimator removes it
from the cells.

Verification
~~~~~~~~~~~~

The unit tests in ``dv/loop`` drive the pilot stream from a testbench with the bound
checker ``cpd_loop_chk`` on. Each pass is written to a dump, and ``dv/loop/loop_model.py``
computes the CPE from the rules above and compares it bit for bit. The error is measured
against the phase applied to the pilots and reported in milliturns. The tests are listed in
the following table.

====================== ==========================================================================
Test                   Checks
====================== ==========================================================================
``loop_random``        300 passes of 1 to 32 pilots, all phases with every eighth on a multiple
                       of 1/8 turn, random reference signs, amplitude spread of ±30%, full-scale
                       and -2^17 values, small sums. Error bound 0.2 mturns.
``loop_ingress``       120 passes over random windows, 30 dB SNR per pilot and a tone 30 dB above
                       the pilots on CP 96. Error bound 4 mturns.
``loop_empty``         No pass after reset, zero-valued pilots, single pilots, pairs with one
                       pilot 30 dB up, and no pass after a second reset.
``loop_back_to_back``  200 passes with beats on every clock, each opening in the clock in which
                       the previous CPE appears.
``loop_reset``         Reset cutting a pass in its beats or its arithmetic, an ignored tail of
                       beats after reset, and a full pass after each reset.
====================== ==========================================================================

Every test checks the latency of each pass against 17 + ceil(n/4) and ``CPE_LATENCY``, the
status against the output and the open-loop outputs on every clock. The measured figures are
given in the following table.

================================================= ==================
Figure                                            Value
================================================= ==================
Largest latency (``loop_cpe_latency_clocks``)     25 clocks
Error, clean pilots (``loop_random``)             0.026 mturns
Error with ingress on CP 96 (``loop_ingress``)    2.0 mturns
Error with ingress, rejection off (model only)    459 mturns
================================================= ==================

The loop is tested here against a testbench model of the pilot stream only. Its timing
against the probe pass at the top level is not tested in this unit.
