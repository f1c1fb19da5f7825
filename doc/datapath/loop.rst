Tracking loop datapath
----------------------

The tracking loop unit measures the common phase error (CPE) and the phase slope of every
symbol from the continual pilots that the probe pass streams on ``cp``, and closes the carrier
and clock loops on them. The pilots of a pass are stored in flops, pilots with outlying power
are left out, and the kept pilots are summed as phasors after their reference sign is
removed. A normalized vectoring CORDIC gives the phase of the sum (the CPE) and of the sums
over the lower and upper half of the span (the slope). The pilots are also summed after the
phase ramp of the window moves since the last update, so that every CPE and slope refers to
one running frame and a window slip moves neither. The phase differences of adjacent
pilots give a coarse timing with a range of eight samples, which brings the window near the
signal before the clock loop takes its reference. Once per data symbol the loops
update, and the unit posts the NCO word and Farrow step for the front end and requests
window slips from the framer, each for the boundary two symbols later. Every step below is
exact integer arithmetic, and a model that follows it reproduces every output bit for bit.

Ports
~~~~~

The ports of ``cpd_loop`` are listed in the following table.

============ ======================== ==========================================================
Port         Modport                  Use
============ ======================== ==========================================================
``clk``      input                    Clock
``rst_n``    input                    Datapath reset, synchronous, active low
``cfg_bus``  ``cpd_cfg_if.loop``      Configuration and ``loops_open`` in, ``loop_status`` and
                                      ``loop_events`` out
``cp``       ``cpd_cp_if.loop``       Continual-pilot beats of the probe pass
``loop``     ``cpd_loop_if.loop``     Boundary reports, symbol decisions, integer offset and
                                      restart in, CPE, corrections and slips out
``dc``       ``cpd_dc_if.loop``       Carrier held near tuner 0 Hz
============ ======================== ==========================================================

Loop interface
~~~~~~~~~~~~~~

``cpd_loop_if`` joins the front end, the framer, the acquisition unit, the sequencer and the
tracking loop. Its signals are listed in the following table. The boundary report fields are
defined in the framer's section, and ``restart_req``, ``restart_index`` and ``restart`` in the
front end's section. The top level drives the signals marked so from other interfaces.

=================== ========= ============= ==================================================
Signal              Width     Driver        Use
=================== ========= ============= ==================================================
``boundary``        1         framer        Boundary report strobe
``period_mark``     1         framer        Period mark report strobe
``bnd_framed``      1         framer        Framed symbol (1) or period mark (0)
``bnd_seq``         16        framer        Sequence number or period number
``bnd_index``       32        framer        Index of the first guard sample
``bnd_next``        32        framer        Index of the next boundary
``bnd_woff``        12        framer        Window offset of the symbol
``bnd_gi128``       1         framer        Guard of the symbol
``bnd_frac``        16        framer        Fractional offset of the acquiring window
``ratio_valid``     1         framer        Symbol ratio strobe
``ratio_seq``       16        framer        Symbol of the ratio
``ratio``           16        framer        Correlation ratio at its last useful sample
``slip_valid``      1         loop          Slip request strobe
``slip_late``       1         loop          Slip direction, 1 moves the window later
``slip_count``      4         loop          Samples of the slip, 1 to 8
``apply_valid``     1         loop          Correction strobe
``apply_index``     32        loop          Elementary index where the correction applies
``nco_word``        24        loop          NCO word of the correction
``step_corr``       32        loop          Step correction of the correction
``step_jump``       32        loop          Position step of the correction
``cpe_valid``       1         loop          CPE of the last pass valid
``cpe``             16        loop          CPE of the last pass
``int_valid``       1         top level     Integer offset confirmed (``acq_status``)
``int_cfo``         8         top level     Integer offset in carriers (``acq_status``)
``rel_valid``       1         top level     ``release_bus.valid``
``rel_seq``         16        top level     ``release_bus.desc.seq``
``rel_preamble``    1         top level     ``release_bus.desc.preamble``
``restart_req``     1         top level     Restart request strobe (sequencer)
``restart_index``   32        top level     Elementary index of the restart (``bnd_index``)
``restart``         1         front end     Restart of the chain
=================== ========= ============= ==================================================

Pilot store
~~~~~~~~~~~

A pass opens with a beat that has ``cp.first`` set and closes with the beat that has
``cp.last`` set, which may be the same beat. The store has 32 slots (``NUM_CP`` + 2), one per
beat in arrival order, and beats may arrive on consecutive clocks. A beat beyond the 32nd of
a pass is ignored, and a bound assertion checks that none arrives. A beat without ``first``
while no pass is open is also ignored. It can only follow a reset of this unit alone, which
cuts a pass. ``cp.span`` selects the half of the span. ``cp.seq`` of the first beat names the pass's
symbol.

The carrier that the front end holds near tuner 0 Hz carries any tuner DC that the front
end has not yet removed (section `Pilot at 0 Hz` of the front-end datapath). While
``dc.held`` is set, its span index is s_h = ``dc.held_carrier`` - (``cfg.window_start`` - 96)
when that lies from 0 to 3599, and a beat with ``cp.span`` = s_h that carries neither
``first`` nor ``last`` is not stored. It therefore takes part in no sum, spacing or count of
the pass. The flag and span are registered, so they are those of the clock before the beat.

The window offset w_s of the pass is the ``bnd_woff`` of the framed report of its symbol
(see `Timing and output`_). The frame of the pass is the last update q with a valid slope,
a walk update included. Its window offset w_q is taken when the pass opens, and it is 0
when there was no such update since the reset or restart. The decision of every earlier symbol has left the update pipeline by
then, because the pass follows the release of the symbol before it.

The next pass must not start before the clock in which ``loop.cpe_valid`` rises for the
previous one, because its beats overwrite the store and share the arctangent. The probe pass
meets this whenever its release wait is at least ``CPE_LATENCY``, since the next transform
is only accepted after the release.

Pilot derotation
~~~~~~~~~~~~~~~~

Every beat j with 18-bit values (I_j, Q_j) and span index s_j lies on bin m_j = s_j - 1800.
The framed value (I^f_j, Q^f_j) is (I_j, Q_j) rotated by

   p = (-16·(((w_s - w_q)·m_j) mod 4096)) mod 2^16

with the rotator of the channel estimator (Channel estimator datapath, section Rotator),
which saturates to 18 bits. It removes the ramp exp(+j·2·pi·(w_s - w_q)·m/4096) of the
slips applied since q and so refers the pilots to the window of q. A rotation by p = 0
returns its input unchanged, so the framed values equal the received ones whenever no slip
came between q and s, and always in manual mode, where ``woff`` is 0. The raw values, the
powers and the coarse timing are not rotated.

The frame follows the window rather than the common timing reference of the descriptor on
purpose. The continual pilots span almost the whole window, so a ramp of one sample turns
them through 0.88 turn and their sum loses its coherence. Derotating by the whole ``woff``
does exactly that once the window has slipped to follow a drifting signal. In a clean
automatic case at 20 ppm, a CPE taken after the whole ramp of ``woff`` = 1 moved by 0.43 turn
between two symbols whose raw CPEs differed by the expected step.

Common phase error
~~~~~~~~~~~~~~~~~~

For the n stored beats j = 0 to n - 1 with reference bit r_j, the CPE is formed in the
following steps.

1. The pilot value is v_j = (I_j, Q_j) when r_j = 0 and v_j = (-I_j, -Q_j) when r_j = 1. It
   is 19 bits wide, so -2^17 negates without overflow. The framed value v^f_j is formed from
   (I^f_j, Q^f_j) in the same way.
2. The power is P_j = I_j^2 + Q_j^2, exact in 36 bits. The total is S = sum of P_j over all n
   beats, exact in 41 bits.
3. Pilot j is kept when (n + 3)·P_j <= 4·S. This is the rule P_j <= 4·(S - P_j)/(n - 1): a
   pilot is left out when its power exceeds four times the mean power of the other pilots.
   The products are exact (42 and 43 bits). A single pilot is always kept, and at least one
   pilot of any pass is kept.
4. The framed slope u^f_s of the pass (section `Phase slope`_, read as signed) is moved by
   a whole turn towards the coarse timing of the framed window. With A and B the coarse sums
   of the pass (section `Coarse timing`_), U = 27264 and Δw = (w_s - w_q) mod 2^12 read as
   signed, let g = u^f_s·B - 4·A·U + Δw·U·B, exact in 50 signed bits. Then u* = u^f_s - 2^16
   when g > 2^15·B, u* = u^f_s + 2^16 when g < -2^15·B, and u* = u^f_s otherwise and
   always when B = 0.
5. In automatic mode the ramp gain of the pass is a = u*·39383, exact in 33 signed bits,
   where 39383 is round(2^26/1704), and a is 0 when the slope of the pass is not valid. In
   manual mode a = q_p·2^20, exact in 34 signed bits, where q_p is the filtered timing of
   the summed pilots (section `Ramp of a manual pass`_). The ramp phase of pilot j is
   t_j = ((a·m_j + 2^25) >> 26) mod 2^16, with the product exact in 45 signed bits and the
   shift arithmetic.
6. (I^d_j, Q^d_j) is (I^f_j, Q^f_j) rotated by (-t_j) mod 2^16 with the rotator of the
   channel estimator, and v^d_j is formed from it as in step 1.
7. X and Y are the sums of the I and Q parts of v^d_j over the kept pilots that neither
   the consistency test nor the screen of a manual pass (both below) leaves out, exact in 24
   bits. These are the summed pilots of the pass. Each of them has weight 1 and every other
   pilot weight 0.
8. The CPE c_s is the phase of (X, Y) given by the arctangent below, read as a signed phase.
   It is the value on ``loop.cpe``, in the release descriptor and in ``loop_status.cpe``.

A window x samples from the signal turns the pilot on bin m by about 16·x·m units, and the
framed slope measures x against the window of the frame, so t_j is the ramp of that timing
on the pilot's own bin and the rotated pilots keep the phase of bin 0 wherever the slope is
valid. The slope wraps about 1.2 samples from the signal, where a ramp taken a turn off
would spread the pilots over many turns, so the coarse timing, which has no wrap within
eight samples, decides the turn as it does for the starting delay of the clock loop. The
coarse sums measure the pass's own window, and the Δw term moves them to the window of the
frame. Their sum stays coherent even when the held delay of the clock loop and a slip of
one input sample in the same direction put the window a whole sample from the signal. The
CPE then moves with the timing only through the error of the slope and through the
difference between the centroid distance D of the pass's pilots and the nominal 1704. Over
every seventh window start and noise-free pilots, a window 0.99 sample from the signal
gives a CPE within 92 units of the phase of bin 0, and within 54 units at window start
187,077, whose pilot centroid is 277 bins off the centre.

A whole-sample move of the window leaves the phase of bin 0 unchanged, and the framed
values carry the ramp of every slip since the frame exactly. Two successive CPEs therefore
differ by the change of the signal's phase, whether a slip, a position step or a held delay
lies between them, and no phase is carried from one frame to the next. For a pass without
a valid slope in automatic mode, t_j is 0, the rotation returns its input unchanged and the
CPE is the phase of the sum of the framed pilots.

With pilots of equal amplitude, an ingress tone that the rule keeps has at most twice their
amplitude, so it moves the CPE by at most asin(2/(n - 1)) radians (11 milliturns for 30
pilots). A stronger tone is left out and moves it only by the loss of one pilot.

The consistency test compares every pilot with the same pilot of the previous pass. The
previous pass is the last pass since the reset or restart of this unit that was not
released as a preamble, with n' beats, pilot values v'_j of step 1 and span indices s'_j. A
pass is released as a preamble when, after it opens and before the next pass opens, a clock
has ``loop.rel_valid`` and ``loop.rel_preamble`` set and ``loop.rel_seq`` equal to the
pass's ``cp.seq``. The first pass that opens after a restart therefore has no previous pass,
whichever run its symbol belongs to, and it serves the next pass like any other. Beats are
paired by span index, as in the pilot drift. The partner of beat j is the lowest slot i among
j - 1, j and j + 1 with i < n' and s'_i = s_j. Beat j has a change when it has a partner, and
its change is

   z_j = v_j·conj(v'_i)    and    r_j = z_j >> 18

for I and Q separately, with z_j exact (39 bits) and >> rounding towards minus infinity
(21 bits). Two beats j - 1 and j that both have a change disagree unless, with
c = r_j·conj(r_(j-1)) exact, Re(c) > 0 and abs(Im(c)) <= Re(c), that is unless their changes
lie within 45 degrees of each other. A beat with a change is inconsistent when at least one of
beats j - 1 and j + 1 (within 0 to n - 1) has a change and the beat disagrees with every such
neighbour. Two such beats are also close when Re(c) > 0 and 4·abs(Im(c)) <= Re(c), within
14 degrees. When at most n/4 pairs of neighbouring beats that both have a change are not
close, each inconsistent beat is left out of the sum of step 7, and otherwise the test leaves
out no pilot. The test acts on that sum only, so the phase slope, the coarse timing, the
pilot drift and the frame keep the pilots of step 3.

Between two passes over a static channel every continual pilot turns by the same common
phase, up to the ramp of a slip, which is below 20 degrees between neighbours up to 224
carriers apart. The received values are compared, because the framed values of two passes
can refer to different frames. A tone that turns against its pilot from symbol
to symbol moves that pilot's change away from both neighbours, while its power can stay near
that of the others in some symbols, where the power rule keeps it. The CPE of every symbol
then carries a different share of the tone. In two-dimensional mode the estimator mixes
pilots of several symbols, so these differences reach every carrier (channel estimator,
section Two-dimensional grid). The continual-pilot carriers of a preamble hold other cells,
so the data symbol after it is compared with the data symbol before it, which is also its
neighbour in the time interpolation of the estimator. Compared with the preamble, almost
every pair would differ, the test would stay off and that CPE would carry the tone. The bound on the pairs that are not
close keeps the test off across a change of the channel and where the pilots are noisy,
because many pairs then differ by more than 14 degrees, so there both passes take the power
rule alone. A tone on one pilot makes at most two pairs differ. A pass without a previous pass has
no beat with a change. In automatic mode the loop has taken passes of many symbols before
the first one drains, but in manual mode the first drained symbol is that pass, which the
screen below covers. The pairing by span index
keeps a change on every other pilot when the beat of the held carrier is dropped or returns
between the two passes. An inconsistent beat differs from at least one
neighbour, so at most n/4 + 1 beats are left out by the test, and with the fewer than
(n + 3)/4 of the power rule the sum of step 7 always holds a pilot.

Screen of a manual pass
~~~~~~~~~~~~~~~~~~~~~~~

In manual mode every pass is also screened against its own pilots. The screen compares the
slopes of the pilot pairs of section `Coarse timing`_ within the pass. A linear ramp of any
size gives every pair the same slope ψ_j/Δ_j, so the window's timing drops out, while a tone
on pilot k turns the phase differences of pairs k and k + 1 and no other. Pair j is used by
the screen when 1 <= Δ_j <= 224 and pilots j - 1 and j are both kept by step 3, and ψ_j is
its phase difference read as signed. Two used pairs j and k differ when

.. math::

   4 \, \lvert \psi_j \Delta_k - \psi_k \Delta_j \rvert > \Delta_j \Delta_k + 32 \, (\Delta_j + \Delta_k)

with the products exact, that is when their slopes differ by more than a quarter of a phase
unit (turns·2^10) per carrier plus 8 units on each pair. Every used pair j is compared with
the used pairs among j - 3, j - 2, j + 2 and j + 3 that lie from 1 to n - 1, which share no
pilot with it. Pair j is loose when it differs from at least one of them, and bad when at
least two of them are used and it differs from every one.

The screen acts when at most 4 pairs are bad and at most 8 pairs are loose. It then leaves
out of the sum of step 7 every pilot k for which at least one of pairs k and k + 1 is used
and every used one of them is bad, and it leaves every bad pair out of the ramp sums A_r
and B_r (section `Ramp of a manual pass`_). Otherwise it leaves out nothing. A pilot that
the consistency test or the screen leaves out is not summed. No pass is screened in
automatic mode.

A tone that the power rule keeps has at most twice the amplitude of the pilot, so with the
10 dB ingress of a data cell (1.36 times the pilot amplitude) the kept pilot lies at least
37 degrees (105 units) off its own phase, and both its pairs differ from every pair that
shares no pilot with them. The tone thus makes its two pairs bad and up to six other pairs
loose. Noise at 30 dB per pilot rarely makes a pair loose, whereas a channel whose phase
curves between the pilots makes many pairs loose and turns the screen off, so the first CPE
of such a channel is formed as before. The screen needs no previous pass, so it leaves such
a tone out of the first pass as well as the later ones, and the CPE of the first data
symbol differs from the later ones only by the loss of that pilot from a coherent sum. It
also catches the passes in which the tone's change happens to lie within 45 degrees of its
neighbours' changes, where the consistency test keeps the pilot and its two pairs would
otherwise turn the ramp by more than a sample.

Ramp of a manual pass
~~~~~~~~~~~~~~~~~~~~~

In manual mode the window does not follow the signal. A window placed a few samples into
the guard turns the pilot on bin m by 16·x·m units, several turns across the span and
beyond the range of the slope, and the plain sum of the pilots keeps only a small part of
its coherence. Its phase then moves by up to 15 degrees whenever a pilot joins or leaves the
sum. The ramp is therefore taken from the coarse timing of the summed pilots of step 7.

A_r and B_r are the coarse sums of section `Coarse timing`_ over the pairs j with 1 <= Δ_j
<= 224 whose pilots j - 1 and j are both summed pilots and that the screen does not leave
out, exact in 24 signed and 21 unsigned bits. The timing of the pass in 1/64 sample is
q = 0 when B_r = 0, and otherwise

.. math::

   q_m = \min\left(\left\lfloor \frac{2^9 \, \lvert A_r \rvert + B_r}{2 B_r} \right\rfloor,\; 511\right),
   \qquad q = \mathrm{sign}(A_r) \cdot q_m

that is 64·4A_r/B_r rounded half away from zero and held within eight samples. The pilots
that the consistency test or the screen leaves out are left out of A_r and B_r too, because
a tone turns the phase differences of both its pairs even when it is left out of the sum.
The coarse sums A and B of the loop keep the pairs of step 3 in both modes.

The timing is filtered over the passes of the run. q_f is the filtered timing, in 1/1024
sample, of the last pass since the reset or restart that was not released as a preamble,
and there is none after the reset or restart until such a pass has ended. The pass takes

.. math::

   q_p = 16 q \;\text{ when there is no } q_f, \qquad
   q_p = q_f + ((16 q - q_f) \gg 2) \;\text{ otherwise}

with the shift arithmetic, exact in 14 signed bits. Its q_p becomes q_f when the next pass
opens, unless the pass was released as a preamble, as for the previous pass of the
consistency test. The gain a = q_p·2^20 of step 5 then gives t_j = round(q_p·m_j/64), the
ramp of a window q_p/1024 samples late. A step of one in q moves the CPE by a quarter of
the centroid bin of the summed pilots, which is 45 units at a centroid 184 bins off the
centre, and q steps with the noise of the pilot phases and when a pilot leaves the sum.
The filter takes a quarter of each step. The manual window is fixed, so the true timing
moves only with a residual clock offset, which the filter follows about four passes late.
A preamble is kept out of q_f because its continual-pilot carriers hold other cells.

With the ramp removed the summed pilots add coherently, so a pilot that leaves the sum moves
the CPE only by its share of the channel phase.

Phase slope
~~~~~~~~~~~

The kept pilots of step 3 are also summed per half of the span, twice. (X_L, Y_L) is the
sum of v_j over kept pilots with ``cp.span`` < 1800, and (X_H, Y_H) the sum of v_j over
the other kept pilots. The arctangent below gives their phases φ_L and φ_H. The sums of v^f_j
over the same pilots give the phases φ^f_L and φ^f_H in the same way. The raw slope and the
framed slope of the pass are

.. math::

   u = (\varphi_H - \varphi_L) \;\mathrm{mod}\; 2^{16}, \qquad
   u^f = (\varphi^f_H - \varphi^f_L) \;\mathrm{mod}\; 2^{16}

each read as a signed phase. Both are valid when each half has at least one kept pilot. A
window placed x samples late against the signal puts exp(+j·2·pi·x·m/4096) on bin m, so
u ≈ 16·D·x, where D is the distance in bins between the centroids of the two halves, about
1704 for a full window. One sample is therefore about U = 27264 slope units, and the slope is
unambiguous for windows within about 1.2 samples of the signal. Beyond about one sample the
half sums also lose coherence, so the slope is used only once the coarse timing below has
placed the window within a sample.

The raw slope is measured with the window offset's ramp left on, which keeps the pilots
coherent while the window follows the signal. It gives the starting delay of the clock loop
and is kept for the comparison with the next symbol. The framed slope of s carries the ramp
of w_s - w_q, at most a few samples, and is compared with the raw slope of q. A slip moves
the window and the ramp of the derotation by the same sample, so it changes neither the
framed slope nor the CPE.

The CPE follows the drift of the signal against the elementary grid only through the error
of the ramp removal, which is small for the drift of one symbol. The carrier loop still starts only
once the drift is small (section `Carrier loop`_), because a window more than a sample from
the signal gives neither a coherent sum nor a valid slope.

Pilot drift
~~~~~~~~~~~

Every update with a valid slope, a walk update included, keeps the values v_j, the span
indices s_j and the keep decisions of its pass as the frame pilots, slot by slot. Let
(x^q_i, y^q_i) be the frame value of slot i, s^q_i its span index and k^q_i its keep flag,
which is set when pilot i was kept in that pass. Every k^q_i is 0 after the reset or
restart. A later pass compares its framed values v^f_j = (x^f_j, y^f_j) with them pilot by
pilot, and pilots are paired by span index. The partner of beat j is the lowest slot i
among j - 1, j and j + 1 (within 0 to 31) with k^q_i set and s^q_i = s_j, and beat j has no
partner when none of them qualifies. Slot j is used when pilot j is kept by step 3 of the
CPE and has a partner i, and its drift product is

.. math::

   d^I_j = (x^f_j x^q_i + y^f_j y^q_i) \gg 17, \qquad
   d^Q_j = (y^f_j x^q_i - x^f_j y^q_i) \gg 17

with the sums of products exact in 37 signed bits and the shifts arithmetic. (X^d_L, Y^d_L)
is the sum of (d^I_j, d^Q_j) over the used slots with ``cp.span`` < 1800 and (X^d_H, Y^d_H)
the sum over the other used slots, each exact in 24 signed bits. The arctangent gives their
phases ψ_L and ψ_H, and the pilot drift of the pass is

.. math::

   \rho_p = (\psi_L - \psi_H) \;\mathrm{mod}\; 2^{16}

read as signed. It is valid when each half has at least one used slot.

The pass and the frame differ by at most the beat of the held carrier (section `Pilot
store`_), so the partner lies at most one slot away. A beat that is dropped or returns
between the frame and the pass shifts the slots above it by one, and the pairing by span
index leaves every other pair intact. Pairing by slot position would give every pilot above
the held one the frame value of its neighbour, whose channel and bin differ, and the drift
would then jump.

The product of a pilot with its own value in the frame removes the channel and the position
of the frame window from it, and leaves the common phase change and the ramp of the move of
the signal against the window since the frame, which the derotation refers to the window of
the frame. The move of one symbol is a small fraction of a sample, so the half sums of the
products stay coherent and ρ_p follows it linearly wherever both windows lie within the
slope's range. The difference of two slopes does not, because the half sums of a window
nearly a sample from the signal lose their coherence, and the drift read from them then
depends on where the window sits.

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

Coarse timing
~~~~~~~~~~~~~

Adjacent pilots are at most a few hundred carriers apart, so their phase difference stays
below half a turn for windows up to eight samples from the signal. The coarse timing is a
least-squares fit of these differences against the pilot spacing.

The phase φ_j of every stored pilot value v_j = (x, y) of step 1 above is taken by a short
arctangent. Its angle z is held in turns × 2^14 and taken mod 2^14.

1. If x < 0, negate both parts and start with z = 2^13. Otherwise start with z = 0.
2. If x and y are both 0, φ_j = 0 and the remaining steps are skipped.
3. Let b be the position of the highest set bit of x OR abs(y) (0 to 17). Shift x and y
   left by 17 - b.
4. For i = 0 to 9, apply the micro-rotation of step 4 of the arctangent with the angle B_i
   of the table below in place of A_i. Both x and y stay within 21 signed bits.
5. φ_j = ((z + 8) >> 4) mod 2^10, in turns × 2^10.

The angle table B_i = round(2^14·atan(2^-i)/(2·pi)) is given in the following table.

===== ===== ===== ===== ===== ===== ===== ===== ===== =====
B_0   B_1   B_2   B_3   B_4   B_5   B_6   B_7   B_8   B_9
===== ===== ===== ===== ===== ===== ===== ===== ===== =====
2048  1209  639   324   163   81    41    20    10    5
===== ===== ===== ===== ===== ===== ===== ===== ===== =====

For j = 1 to n - 1 the spacing Δ_j is the ``cp.span`` of beat j less that of beat j - 1.
Pair j is used when 1 <= Δ_j <= 224 and pilots j and j - 1 are both kept by step 3 of the
CPE. With ψ_j = (φ_j - φ_(j-1)) mod 2^10 read as signed, the coarse sums over the used
pairs are

.. math::

   A = \sum_j \psi_j \, \Delta_j, \qquad B = \sum_j \Delta_j^2

exact in 24 signed and 21 unsigned bits. A window x samples late gives ψ_j ≈ x·Δ_j/4, so
x ≈ 4A/B. A pass without a used pair gives A = B = 0. Pairs wider than 224 carriers are left
out because their difference would wrap at about nine samples. In a floating-point study
over every third window start, windows from -8 to +8 samples and 30 dB SNR per pilot, 4A/B
was within 0.17 samples of the window's position.

Timing and output
~~~~~~~~~~~~~~~~~

The rejection scan reads four slots per clock, with their frame pilots, into registers, and
the products (n + 3)·P_j and the drift products are formed from those registers in the next
clock. The drift sums are formed with the phasor sums. The six arctangents of the halves
(raw, framed and drift) run side by side, each with two micro-rotations per clock. The ramp
scan then reads the framed values of four slots per clock again, rotates them with four
rotators and sums the kept ones, and a seventh arctangent gives the CPE. The loop's
rotators give the values of the estimator's rotator at the same latency, but turn the input
by the quadrant in the table clock and apply the first-order trims as products of their own
in the complex multiply. The first clock in
which ``loop.cpe_valid`` is high comes 43 + 2·ceil(n/4) clocks after the clock of the last
beat. ``CPE_LATENCY`` (``cpd_loop_pkg``) is 59, the value for a full store. The steps are
listed in the following table.

=============================== ===============
Step                            Clocks
=============================== ===============
Ramp phases                     1
Derotation                      4
Beat capture, power and store   2
Rejection scan                  ceil(n/4)
Power scaling                   1
Keep decision and phasor sums   3
Fold and normalization          2
Micro-rotations                 9
Slope turn                      1
Ramp gain                       1
Ramp scan                       ceil(n/4)
Pilot ramp phases               1
Rotation                        4
Sign and keep                   1
Phasor sum                      1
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
enough in every case. The top level sets ``CPE_WAIT`` to 64. The raw and framed slopes, their valid flag, the pilot drift and its valid flag, the coarse sums, the
pass's sequence number and the window offset of its symbol are held with the CPE. An update
with a valid slope copies the values and keep decisions of the store into the frame pilots,
which the store still holds because the next pass opens only after the release. The pilot phases run in a pipeline of 7 clocks beside the store, and a second scan
of four slots per clock forms the coarse sums behind the keep decisions. The sums are final
before ``loop.cpe_valid`` rises, which a bound assertion checks. A third scan runs beside the
coarse scan for the ramp of a manual pass. For group g it holds pairs 4g - 3 to 4g + 6 in a window, of
which it reads the four highest from the store and shifts the others on from the last
group. Each pair is compared with the pairs two and three above it in two clocks, and
meets the pairs below it in their comparisons. In the third clock the scan forms the group
sums of A_r and B_r twice, once with the bad pairs left out and once with them, and adds
them to the totals in the fourth. The divider's operands are formed from both pairs of
totals and chosen in one clock, and a restoring divider then gives three bits of q_m per
clock, comparing the remainder with the seven multiples of the step's divisor at once. q_p is formed from q and
q_f without a register, and it is final before the ramp gain is taken, so the latency is the same in both modes, which a bound assertion checks.
The unit keeps the ``bnd_woff`` of the last four framed reports in entries addressed by ``bnd_seq``
mod 4, and a pass takes the entry of ``cp.seq`` mod 4. The entries are 0 after the reset.

A window without continual pilots gives a pass with no beat. ``loop.cpe_valid`` then stays
low, so the release takes a CPE of 0. The pilot list depends only on static fields, which
change only while the datapath is in reset, and the reset clears ``loop.cpe_valid``. A pass
whose kept pilots sum to zero also gives a CPE of 0, with ``loop.cpe_valid`` set.

Symbol decisions
~~~~~~~~~~~~~~~~

The loops update once per symbol, at its decision. The decision of symbol s is the first
clock of a release request of the acquisition unit (``rel_valid`` high after a clock with it
low) with ``rel_seq`` = s. Every probed symbol gives one request, whether it is released,
released as a preamble or dropped. A symbol framed before a restart whose pass ends after
it is dropped as stale (Acquisition datapath, section Restart of the unit), and the top
level hides its request from ``rel_valid``, so it makes no decision. A decision is a loop update when all of the following
hold, and is ignored otherwise:

* the datapath runs in automatic mode (``cfg.manual`` = 0) and ``loops_open`` is 0,
* ``rel_preamble`` is 0,
* the held CPE is valid and belongs to s (the pass's ``cp.seq`` is s).

After the reset, a restart or a clock with ``loops_open`` set, the updates are walk updates
until one is taken as the reference update (section `Walk to the signal`_). The reference
update stores the CPE, the slope and the window offset of s, sets θ to 0, sets the slip count
as given in that section and τ as given below, and it changes no output. The integrators keep their values
through an open period. Preamble decisions are ignored, so the loops hold across preambles
and the next data symbol is compared with the last one before it. ``loops_open`` changes at
boundaries, which are thousands of clocks away from any decision.

Walk to the signal
~~~~~~~~~~~~~~~~~~

Before the reference, each update checks the coarse timing of its pass. Let P be the slip
requested by the walk update of symbol s - 1 in samples (positive for a late slip, negative
for an early one), or 0 when there was no walk update of s - 1 or it requested none. That
slip is not yet in the window of s. The update of s is the reference update when abs(4A) <= B
and either P = 0 or the slope of s is valid. Otherwise it is a walk update. It forms
X = 2·(4A + P·B), twice the window's position after the pending slip in units of B, and
requests a slip of c samples, where c is the number of k from 1 to 8 with X < -(2k - 1)·B
less the number of k from 1 to 8 with X > (2k - 1)·B. A positive c requests a late slip of c
samples, a negative c an early slip of -c samples, and c = 0 requests none. The window
therefore moves by its position rounded to whole samples, at most eight, in one step.

The comparisons need only fixed odd multiples of B, formed by shifts and adds, so no
divider is used. A walk update
changes nothing else, and its slip is requested with its post like a slip of the clock
loop. The reference update sets the slip count n_s to P, so that a walk slip still on its
way to the window is counted. The record of the last walk update is cleared, like the
reference, after the reset, a restart or a clock with ``loops_open`` set.

A window within one sample of the signal is therefore taken as the reference at once. A
window further away is moved to the signal by the first walk update, and the next data
symbol framed after that slip is normally taken as the reference. At 100 ppm a window
that drifted four samples before the loops closed is taken as the reference two symbols
after the loops close (three when a preamble lies between), where a walk of one sample per
symbol needed about seven.

Carrier loop
~~~~~~~~~~~~

A correctly tuned window with centre carrier k_c = ``cfg.window_start`` + 1704 sees its CPE
move by -k_c·Ng/4096 turns from one symbol to the next. In CPE units this expected step is
E = (-16·k_c·Ng) mod 2^16, with Ng = 64, or 32 when ``bnd_gi128`` of the last framed report is
set. At an update for symbol s, with p and c_p the symbol and CPE of the last update:

.. math::

   m = (s - p) \;\mathrm{mod}\; 2^{16}, \qquad
   d = (c_s - c_p - m E) \;\mathrm{mod}\; 2^{16} \text{ read as signed}, \qquad
   \theta \leftarrow \mathrm{sat}_{20}(\theta + d)

θ is the phase error in turns·2^16 since the reference, unwrapped symbol by symbol, which
holds while the residual offset stays below half a turn per symbol (about 0.49 carrier). The
proportional-plus-integral filter gives the loop's part of the NCO word:

.. math::

   I_f \leftarrow \mathrm{sat}_{40}\left(I_f + ((\theta \cdot 2^{16}) \gg \texttt{cl\_ki\_shift})\right),
   \qquad
   L = \mathrm{sat}_{40}\left(I_f + ((\theta \cdot 2^{13}) \gg \texttt{cl\_kp\_shift})\right) \gg 16

where L is a 24-bit word. I_f is 0 after the reset or restart and holds 16 fraction bits.
With the reset shifts (4 and 10) in the 8 MHz mode the proportional gain is about 0.25 and
the integral gain about 0.03 of the phase error per symbol. A word applies about two and a
half symbols after the symbol it was measured on, and the loop stays stable for three.

The filter above does not run on every update. Every update sets p and c_p, whether it
changes θ or not. The carrier loop starts once after each reference, at a start update that
takes the whole frequency at once:

.. math::

   \theta \leftarrow 0, \qquad
   I_f \leftarrow \mathrm{sat}_{40}\left(I_f + ((d \cdot F) \gg 4)\right), \qquad
   L = \mathrm{sat}_{40}(I_f) \gg 16

F is 32264 (8 MHz, Ng = 64), 32514 (8 MHz, Ng = 32), 24198 (6 MHz, Ng = 64) or 24385
(6 MHz, Ng = 32), which is round(16·4096·K/Ns), the I_f change that removes a phase step of
one CPE unit per symbol. The start update is the first of the following.

* The fast update of the clock loop (section `Clock loop and slips`_), when it has m = 1,
  abs(ρ) <= 4096 and abs(d) <= 4096. The bound on d keeps a CPE step that the pilots of a
  window still off the signal have made incoherent out of the word.
* Otherwise the first update from the settling update of the clock loop on (section
  `Position steps`_) that has m = 1, is no jump update and takes back no position step.

A larger drift moves the CPE with the window's position against the signal, so d would
carry the clock error until the clock loop has taken it out. An update leaves θ, I_f and L
unchanged in the following cases:

* before the start update,
* when its symbol follows the start update or the last restart update (below) by 1 or 2
  (modulo 2^16), because its CPE step was made with the word from before it,
* when it is a jump update or takes back a position step, because a position step moves
  the CPE by its ramp at the pilots' centroid.

Every other update runs the filter above, with one exception during the pull-in. Until the
pull-in flag is set (section `Pull-in flag`_), an update that would run the filter with
m = 1 and abs(d) > ``SETTLE_STEP`` is a restart update instead. It takes the whole
frequency at once with the rule of the start update, and the updates whose symbols follow
it by 1 or 2 leave θ, I_f and L unchanged. ``SETTLE_STEP``
(``cpd_loop_pkg``) is 128. The start measures d on a window whose timing the clock loop is
still correcting, so its frequency can be off by several hundred CPE units, which the
filter alone would take five or more updates to remove. The reference clears the start,
so the loop starts again after a restart or an open period.

NCO word and step
~~~~~~~~~~~~~~~~~

With K = 2048 NCO LSBs per carrier in the 8 MHz mode and 1536 in the 6 MHz mode, the word
of every post is

.. math::

   W_f = -\left((f \cdot K + 2^{15}) \gg 16\right), \qquad
   W_i = -n_i \cdot K, \qquad
   W = (W_f + W_i + L) \;\mathrm{mod}\; 2^{24}

where f is the fractional offset and n_i the integer offset in use, each the shift in
carriers that removes the offset, as ``frac_cfo`` is defined. f is ``bnd_frac`` of the first
framed report of the run, and 0 before it. n_i is ``int_cfo`` taken when ``int_valid`` rises,
and 0 before. L and the step correction C are 0 until the first update after the reference.

Posts
~~~~~

Each event of the following table posts (W, C) for one boundary on ``apply_valid`` and
``apply_index``, at most 20 clocks after the event.

================================= ============================================================
Event                             Boundary of the post
================================= ============================================================
First framed report of the run    That boundary, b_0 (a late post, word only)
``int_valid`` rises               ``bnd_next`` of the last framed report
Decision of symbol s              ``bnd_next`` of the last framed report, which must be the
                                  report of s + 1, so the post names b_(s+2)
================================= ============================================================

Each post also carries ``step_jump``, which is 0 unless the update of the decision made a
position step (section `Position steps`_). A decision that does not find the report of s + 1
posts nothing. With a running input this cannot happen, because b_(s+1) follows the last
useful sample of s by at most Ng samples. It happens when the input stops after the window of
s and before b_(s+1), and the last framed report is then the one of s. A bound assertion
checks that every decision finds the report of s + 1 or has the report of s as the last
one. Every post carries the full word and step, so the value in
force at b_k is the one formed from the results of the symbols up to k - 2. The slip of an
update is requested together with its post and is applied by the framer at the same
boundary.

The decision of s comes about 7,000 clocks after the last useful sample of s (the transform,
the probe pass and ``CPE_WAIT``), and b_(s+2) is at least 4,128 elementary samples (33,024
clocks at 8 MHz) after it, so the post arrives in time as long as every release request is
raised within one symbol. The post for b_0 comes about 20 clocks after the front end formed
that output, which the front end allows for a post that changes only the word.

Clock loop and slips
~~~~~~~~~~~~~~~~~~~~

The clock loop works on the slope and the pilot drift. With u_q and w_q the raw slope and
window offset of the last update q that had a valid slope, an update for symbol s with a
valid framed slope u^f_s forms the drift of the signal over the elementary grid since then,
and the error of the window after the slips already requested:

.. math::

   \sigma = \left(u_q - u^f_s\right) \;\mathrm{mod}\; 2^{16}, \qquad
   \gamma = \left(u_s - u^f_s - U (w_s - w_q)\right) \;\mathrm{mod}\; 2^{16}

   \tau \leftarrow \mathrm{sat}_{24}(\tau + \sigma - \gamma), \qquad e = \tau - U \cdot n_s - Z

where σ and γ are read as signed, U = 27264, n_s is the slip count, which starts at the
reference and follows every slip requested after it, and Z is the zero of the loop (below).
The drift ρ is the pilot drift ρ_p of the pass (section `Pilot drift`_) when it is valid, and
σ otherwise. The frame pilots of ρ_p and the slope u_q belong to the same update q. τ follows
the slopes, which give the position of the window, and every use of the drift below takes ρ.
Two changes to this form come from the
position steps of section `Position steps`_. The first update whose symbol is at or after
the symbol that first sees a position step p adds p to σ and to ρ before τ is formed ("takes
back the step"), and the window error is e = τ - U·n_s - Π - Z, with Π the sum of the
position steps requested since the reference. ρ and σ are the drift alone, and a slip
between q and s leaves them unchanged. γ is 0 when w_s = w_q. Otherwise it is the amount by
which the slip's move of the raw slope, u_s - u^f_s, differs from U·(w_s - w_q). τ therefore
follows the raw slope of the window while the window is counted in units of U, and the window
error e has no bias from a pilot set whose centroid distance D is not exactly 1704. τ is the
delay of the signal against the window of the reference symbol, positive when the signal is
later. It is set to -u'_s by the first update from the reference on whose slope is valid,
and that update changes nothing else in the clock loop. Here u'_s is the raw slope moved by a
whole turn towards the coarse timing of the same pass, with A and B the coarse sums:

* u'_s = u_s - 2^16 when u_s·B - 4·A·U > 2^15·B,
* u'_s = u_s + 2^16 when u_s·B - 4·A·U < -2^15·B,
* u'_s = u_s otherwise, and always when B = 0.

The products are exact in 44 signed bits. A window taken as the reference near the edge of
the slope's range can read a slope of the other sign, and the starting delay would then be
wrong by 2.4 samples and the loop would slip away from the signal. The coarse timing has no
such wrap within eight samples, so it decides the turn. σ and ρ are taken modulo 2^16 and
need no such guard.

The loop holds the timing that it finds instead of moving the signal onto the elementary
grid. A static delay of a fraction of a sample needs no correction, because the estimator
removes it with the channel, whereas the loop could take it out only through the rate and
would move the window by several ppm for many symbols. Z is 0 after the reset, a restart and
the reference update, and only the settling update (section `Position steps`_) and its hold
updates change it. The settling update forms x = a + 2ρ from the position a = τ - U·n_s - Π
of the signal against the window, with τ after its own update. x is the position that the
window reaches at b_(s+2), where the rate correction of the update applies. It requests a
slip of c(x) samples, where c(x) is the number of k = 1 to 4 with x > (2k - 1)·U/2 less the
number of k = 1 to 4 with x < -(2k - 1)·U/2 (x rounded to whole samples, at most four). A
positive c requests a late slip. It sets n_s ← n_s + c(x) and Z = x - c(x)·U, and its own e
is taken as 0. The static delay found at the reference and the drift that built up before the
rate was found thus stay in the window as a delay of at most half a sample.

Each hold update of the settling update sets Z ← Z - γ before its e is formed. Z counts the
slips still on their way to the window, the settling slip among them, as U, but near half a
sample, where that slip comes, the raw slope is not linear in the window's position, and a
one-sample slip moves it by up to about 3 % more than U. τ takes the true move through γ.
Without the change of Z the rest would stay in e as an error of a few hundredths of a sample,
and the filter would take it out through the rate and move the window by about 1 ppm for many
symbols. γ is 0 in a hold update whose window carries no slip.

The slip rule of every other update uses T = 20448, three quarters of U:

* e > T requests a late slip, n_s ← n_s + 1 and e ← e - U,
* e < -T requests an early slip, n_s ← n_s - 1 and e ← e + U,
* otherwise no slip is requested.

A slip therefore leaves the error at about a quarter sample on the other side, which is the
hysteresis. At most one slip is requested per update, and the framer moves the window by one
elementary sample at b_(s+2). Only a walk update, the fast update and the settling update
request a slip of more than one sample. The filter then gives the step correction:

.. math::

   I_c \leftarrow \mathrm{sat}_{28}\left(I_c + ((\rho \cdot 2^{12} + e \cdot 2^9) \gg \texttt{sl\_ki\_shift})\right),
   \qquad C = \mathrm{sat}_{28}\left(I_c + ((e \cdot 2^4) \gg \texttt{sl\_kp\_shift})\right)

where I_c is 0 after the reset or restart. The integrator follows the rate of the drift and
pulls the window error back, and the proportional term damps it. With the reset shifts (6
and 12) in the 8 MHz mode about a fifth of a rate error is removed per update.

Two updates differ from this rule, so that the loop takes the whole rate at once:

* The fast update is the first update with a valid slope after the one that set τ, taken
  only when its symbol is the one after q (s - q = 1 modulo 2^16). Until such an update
  comes, every later update waits for it. Its integrator increment is (ρ·G) >> 8 in place of
  the term above, which is the full step correction for the drift ρ. G is 1212 (8 MHz,
  Ng = 64), 1221 (8 MHz, Ng = 32), 1616 (6 MHz, Ng = 64) or 1628 (6 MHz, Ng = 32), with Ng
  from ``bnd_gi128`` of the last framed report. G is round(2^8·S/(U·Ns·10^-6)), where S is
  the step correction of 1 ppm (536.87 LSBs at 8 MHz and 715.83 at 6 MHz).
* The hold updates of the fast update add nothing to I_c. They are the updates whose q is
  the fast update's symbol f or the symbol after it ((q - f) mod 2^16 < 2), because their ρ
  still holds the drift of a window before b_(f+2), where the fast post applies. With
  consecutive data symbols they are the two updates after the fast update.
* The settling update is a second fast update. Its increment is (ρ·G) >> 8, which removes
  the error of the first rate estimate, and its own hold updates, defined in the same way
  with its symbol in place of f, add nothing to I_c.

The updates of the pull-in leave e out of the filter. They are the updates from the one
after the update that sets τ up to the last hold update of the settling update, the
settling update itself excepted. Such an update adds (ρ·2^12) >> ``sl_ki_shift`` to I_c
unless it is the fast update, a hold update or an update made before the fast update, and it
gives C = sat_28(I_c) without the proportional term. An update before the fast update adds
nothing because the fast update measures the rate of the same uncorrected windows and takes
all of it. Its own increment would be counted twice, and when a preamble lies between it and
the frame its ρ holds the drift of two symbols. Their error is the static delay and the
drift from before the rate was found, which the settling update takes into Z, and the e
terms would take it out through the rate, which moves the window by several ppm. Z is 0
before the settling update, so the slips keep the window within the range of the slope.
The fast update requests a slip of c(e + 2ρ) samples in place of the rule with T, with
n_s ← n_s + c and e ← e - c·U, because the window that its slip reaches at b_(s+2) carries
the drift of two more symbols. The hold updates request no slip, since the windows from
that boundary on already carry the slip of the fast or settling update. The
other updates of the pull-in follow the rule with T.

The reference, a restart and a clock with ``loops_open`` set cancel a fast update that has
not come yet and the hold updates. A 100 ppm clock offset (53,687 step LSBs,
a drift of 0.42 samples per symbol) gives 55,600 at the fast update and 53,540 at the
settling update, and it sets the clock flag 6 updates after the loops close, with one late
slip of two samples (``loop_track_ppm``). An update without a
valid slope leaves τ, n_s, I_c and C unchanged, and L and C hold between updates. The drift must stay below
about 1.2 samples per symbol, which is 290 ppm.

The reference is taken only with the window within one sample of the signal, so a drift of
up to eight samples that builds up before the loops close is walked off first. The clock
loop then starts from the window's true position.

Position steps
~~~~~~~~~~~~~~

A position step moves the signal against the elementary grid at one boundary by a fraction
of a sample, through the Farrow resampler, and leaves the rate alone. Whole samples are
still moved by slips, which the estimator sees in ``woff``. Only a jump update makes a step.
A jump update is an update with a valid slope, other than the fast update, the settling
update and their hold updates, made while the clock flag is set (as judged up to the
update before), with abs(ρ) > J = 852, the rate bound of the clock flag. A locked clock loop
sees abs(ρ) <= 852, so such a change is a step of the signal's timing, such as an input
sample lost or doubled, and not a rate. The next update with a valid slope after such a
jump update is a jump update as well, whatever its ρ, because a jump inside a window is
split over that window and the next. It is the second part of the jump, and the update
after it follows the rule above again.

The settling update is the first update with a valid slope whose symbol follows the fast
update by 3 or more (modulo 2^16, below 2^15) and the last update q with a valid slope by 1.
Its window is the first whose drift comes from the fast step. The second condition keeps a
preamble between q and s out of its ρ, which would then hold the drift of two symbols and
take twice the rate. It sets Z as given in section `Clock loop and slips`_ and marks the
point from which the carrier loop may start (section `Carrier loop`_). The error left by the
pull-in is kept as a static delay and not taken out with a step, because a step there
moves the channel seen by the two-dimensional estimator, which does not see fractional
steps.

A jump update forms e as above and then replaces the slip rule and the filter of section
`Clock loop and slips`_ with the following steps.

1. No slip is requested. The passes of the next symbols are framed to the window of this
   update, and a slip here would leave them more than a sample away from the signal when
   the held delay and the jump have the same sign, so that their pilots lose coherence. A
   step below -U/2 is limited by the least Farrow step at 8 MHz (section Corrections in
   automatic mode of the front end), and the loop takes what is left as a drift.
2. The step is p = e. Π ← Π + p, p is recorded for symbol s + 2, and e ← 0.
3. The integrator increment is 0. C = sat_28(I_c + ((e·2^4) >> ``sl_kp_shift``)) as
   usual, with e = 0.
4. The post of the update carries ``step_jump`` = (p·H + 2^7) >> 8 input samples with 28
   fraction bits, where H is 5041041 at 8 MHz and 6721389 at 6 MHz, round(2^8·N/U) with N
   the nominal step of the front end. Every other post carries 0.

At most two steps are recorded at a time. The update whose symbol is first at or after a
recorded symbol takes the step back into ρ and clears the record. The reference sets Π to 0
and clears the records, and a restart or a clock with ``loops_open`` set cancels a settling
update that has not come yet.

In the two-dimensional mode the symbols between a jump and its step still mix pilots of two
timings in the time interpolation, because neither the jump nor the step reaches ``woff``.

The front end applies the step at the boundary that the post names, so the window of s + 1
still carries the whole error and the window of s + 2 is the first without it. For a timing
jump inside the window or guard of symbol t the symbols t and t + 1 carry the jump. The jump
update of t takes out the part that t sees from t + 2 on, and its second part at t + 1 takes
out the rest from t + 3 on. Symbol t + 2 therefore carries only the rest as a static delay,
and no part of the jump reaches the rate. When the part in t gives abs(ρ) <= J, the jump
update comes at t + 1 and that part goes through the filter as a drift, which moves C by
about 2 ppm at most. The jump test uses ρ after any step it takes back, and a record is
taken back only by an update with a valid slope. A jump of half an elementary sample (one
input sample lost at 8 MHz) gives ρ of about 13632.

Lock flags and phase-error bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every non-reference update is judged. The carrier loop is in bounds when it has started
and abs(θ) <= ``cfg.lock_threshold``. The clock loop is in bounds when its slope was valid and compared
with an earlier one, abs(e) <= 6816 (a quarter sample) and abs(ρ) <= 852 (about 7.5 ppm at
8 MHz), with ρ after any step it takes back and e after any slip or position step of the
update. Each flag is set after 4 consecutive updates in bounds and cleared after 4
consecutive updates out of bounds. Both flags are 0 after the reset or restart and in manual
mode, and they hold while ``loops_open`` is set.

After the carrier flag is set, the phase error stays within twice the threshold: every
update made while ``carrier_lock`` is set has abs(θ) <= 2·``cfg.lock_threshold``. The bound
checker asserts this in every test unless the test turns it off because it disturbs the
loop on purpose.

Pull-in flag
~~~~~~~~~~~~

The pull-in flag ``loop_status.settled`` tells the sequencer that both loops have taken out
the offsets that the clean-signal target needs. It is set by the first update, made at or
after the settling update of the clock loop (that update included), that has m = 1, is
no jump update, takes back no position step and meets one of the following:

* it runs the carrier filter with abs(d) <= ``SETTLE_STEP``,
* its symbol follows the start update or the last restart update by exactly 1 and
  abs(d - d_S) <= ``SETTLE_STEP``, where d_S is the d taken by that start or restart update
  and the difference is formed in 17 signed bits.

The flag then stays set. It is cleared by the reference, a restart and a clock with
``loops_open`` set, and it is 0 after the reset and in manual mode.

The first rule measures the carrier word in force over the update's own window and the
previous one. The second compares two measurements made with the same word before the
start applies, so their difference is the error of the frequency that the start took. In
both cases the word from b_(s+2) on is within ``SETTLE_STEP`` of the signal, a residual of
0.0019 carrier whose inter-carrier interference lies about 49 dB below the signal, and the
Farrow step carries the rate of the settling update. The sequencer samples the flag at
boundaries, like the lock detectors, and enters FILL at b_k only when it is set, so every
symbol from the release point on is framed after both corrections have applied.

Status and restart
~~~~~~~~~~~~~~~~~~

The status fields are listed in the following table.

============================== ===========================================================
Field                          Value
============================== ===========================================================
``loop_status.cpe``            CPE of the last pass, 0 after reset, updated with ``loop.cpe``
``loop_status.cfo``            W of the last post whose boundary has been reported
``loop_status.sco``            C of the last post whose boundary has been reported
``loop_status.carrier_lock``   Carrier lock flag
``loop_status.clock_lock``     Clock lock flag
``loop_status.settled``        Pull-in flag
``loop_events``                0
============================== ===========================================================

In manual mode nothing is posted and no slip is requested, so ``cfo`` and ``sco`` read 0 and
the front end and framer run from their manual registers. A pulse on ``loop.restart`` resets
the unit as the datapath reset does.

Verification
~~~~~~~~~~~~

The unit tests in ``dv/loop`` drive the pilot stream from a testbench with the bound
checker ``cpd_loop_chk`` on. Each pass is written to a dump, and ``dv/loop/loop_model.py``
computes the CPE from the rules above and compares it bit for bit. ``dv/model/check_loop.py``
replays the same passes through the chain's own model (``bt_loop``), so both models are held
to the design. The error is measured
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
``loop_ingress_start`` 20 runs of 8 passes, each after a reset, over random windows at 40 dB SNR
                       per pilot, a tone of 0.75·sqrt(10) times the pilot amplitude on CP 96
                       from the first pass on, turning 3/8 turn a pass. Error bound 12 mturns.
``loop_ingress_held``  As ``loop_ingress_start``, with one beat other than the tone's missing
                       from every odd pass. Error bound 12 mturns.
``loop_empty``         No pass after reset, zero-valued pilots, single pilots, pairs with one
                       pilot 30 dB up, and no pass after a second reset.
``loop_back_to_back``  200 passes with beats on every clock, each opening in the clock in which
                       the previous CPE appears.
``loop_reset``         Reset cutting a pass in its beats or its arithmetic, an ignored tail of
                       beats after reset, and a full pass after each reset.
``loop_manual_guard``  Manual mode, 40 runs of 12 passes, each after a reset, of a static channel
                       seen through a window 2 to 6 samples early (the first run at window
                       7,212), 35 dB SNR per pilot. Error bound 2 mturns against the phase of
                       bin 0.
``loop_manual_guard_`` Each run of ``loop_manual_guard`` sent twice, the second time after a
``tone``               reset and with a tone of 0.75·sqrt(10) times the pilot amplitude on CP 96
                       from pass 5 on, turning 3/8 turn a pass. Every pass with the tone within
                       64 LSB of the same pass without it, error bound 3 mturns.
``loop_manual_guard_`` As ``loop_manual_guard_tone`` with the tone from the first pass on.
``first``
``loop_manual_guard_`` As ``loop_manual_guard_tone`` without the tone, the beat of one carrier
``held``               other than CP 96 missing from every odd pass instead.
``loop_manual_random`` Manual mode, 80 runs of 5 passes, each after a reset, over random windows
                       placed -10 to +10 samples from the signal, the last pass of a run with
                       random spans and gaps beyond 224 carriers or with full-scale and -2^17
                       values. Error bound 2 mturns on the clean passes within 7.5 samples.
====================== ==========================================================================

Every test checks the latency of each pass against 43 + 2·ceil(n/4) and ``CPE_LATENCY``, the
status against the output and the open-loop outputs on every clock. The measured figures are
given in the following table.

================================================= ==================
Figure                                            Value
================================================= ==================
Largest latency (``loop_cpe_latency_clocks``)     59 clocks
Error, clean pilots (``loop_random``)             0.026 mturns
Error with ingress on CP 96 (``loop_ingress``)    2.0 mturns
Error with ingress, rejection off (model only)    495 mturns
Error with ingress from the first pass            11.9 mturns
(``loop_ingress_start``)
Error, manual window in the guard                 1.52 mturns
(``loop_manual_guard``)
Step against the twin, late tone                  28 LSB
(``loop_manual_guard_tone``)
Step against the twin, tone from the first pass   30 LSB
(``loop_manual_guard_first``)
Step against the twin, held beat                  18 LSB
(``loop_manual_guard_held``)
Error, manual window within 7.5 samples           0.41 mturns
(``loop_manual_random``)
================================================= ==================

The carrier and clock loops are tested with the testbench ``tb_cpd_loop_track``, which
drives the unit with boundary reports, pilot passes and decisions from a symbol plant. The
plant carries a carrier offset and a clock offset, applies every post (word, step and
position step) at the boundary it names and every slip at the boundary after its request,
and draws the pilots of each symbol with the window offset and drift of that symbol, at
30 dB SNR per pilot where noise is on (46 dB in the tests of the held delay, which stand
for a clean signal). It can also start the signal at a fraction of a sample, step the
signal's timing at a boundary or split the step over two windows, change the clock or
carrier offset halfway through, restart the unit, after which the symbol framed before the
restart makes no decision, as in the chain, and stop the input after the window of a
symbol, whose decision then finds no next report. It can hold one continual pilot on
``dc`` from a given pass on, either for good or changing every given number of passes, and
add a tone of given amplitude to one continual pilot. The tone's phase advances by its bin
times Ng/4096 turns a symbol and follows the window offset but not the signal's delay, as a
tone fixed at the input does. The dump of every event is replayed by
``dv/loop/track_model.py``, written from this section, which must reproduce every post,
slip, loop update with its pull-in flag and pair of coarse sums exactly. All forty-three
tests matched the model.
The coarse timing 4A/B of the data passes was within 0.07 samples of the plant's window
position in every test except two: ``loop_track_saturate_clock``, whose window runs
thousands of samples away on purpose, and ``loop_track_turn_guard`` at 12 dB per pilot
(0.74 samples).

The stimulus and results are given in the following table. The lock symbol is the first
update with the flag set, the slips are counted in samples, and the final figures are taken
after the last symbol. The held delay is the plant's delay of the signal against the window
at the end. The rate error is the largest difference between the clock offset and the
step correction in force, in ppm, over the symbols at which the clock flag is set, and it
must stay below 1 ppm. The CPE step is d of the carrier loop (section `Carrier loop`_) at
every update made with the carrier flag set, the quantity that the sequencer's frequency
detector holds to ``LOCK_THRESH.LOCK`` (1,024 at reset).

=============================== ======================================== ===========================
Test                            Stimulus                                 Result
=============================== ======================================== ===========================
``loop_track_freq``             8 millicarriers, loops closed from       Carrier lock at symbol 5,
                                symbol 2, 60 symbols                     residual 0.19 mcarrier
``loop_track_ppm``              100 ppm                                  Step 53,506 (100 ppm is
                                                                         53,687), 1 late slip of 2
                                                                         samples, both locks at 8,
                                                                         held delay -0.38 samples
``loop_track_ppm_6m``           6 MHz mode, -100 ppm, -5 millicarriers   Step -71,839 (-71,583),
                                                                         1 early slip of 2 samples,
                                                                         both locks at 8
``loop_track_slips``            100 ppm, -100 ppm from symbol 50,        3 late and 5 early slips,
                                100 symbols, phase bound off             4 jump updates at the
                                                                         change, both locks
                                                                         regained, held delay
                                                                         -0.34 samples
``loop_track_preamble``         Every sixth symbol a preamble, 60 ppm,   Both locks at 9, no bound
                                6 millicarriers                          violation
``loop_track_saturate_carrier`` 0.3 carrier, 0.3 more from symbol 30,    θ held at 524,287
                                both carrier shifts 31
``loop_track_saturate_clock``   150 ppm with both clock shifts 0         Step correction reaches
                                                                         2^27 - 1
``loop_track_offsets``          Fractional -12,000, integer 5 carriers   Carrier lock at 9,
                                from symbol 3, loops closed at 6,        residual 0.09 mcarrier
                                GI 1/128, window 70,001
``loop_track_restart``          Restart at symbol 30, 80 ppm, 7          Both runs match the
                                millicarriers, fractional 3,000          model, both locks
                                                                         regained at 37
``loop_track_ppm_late_close``   -100 ppm, loops closed at symbol 7 with  5 walk slips, locks at 16,
                                the window 2.9 samples late, phase       held delay 0.02 samples
                                bound off
``loop_track_walk_early``       -100 ppm, loops closed at symbol 18      10 early slips, both locks
                                with the window 7.5 samples late, 100    at 28, held delay 0.07
                                symbols, phase bound off                 samples
``loop_track_walk_late_6m``     6 MHz mode, GI 1/128, 100 ppm, 5         10 late slips, locks at
                                millicarriers, loops closed at symbol    28, held delay -0.09
                                18 with the window 7.4 samples early,    samples
                                100 symbols, phase bound off
``loop_track_walk_preamble``    -100 ppm, -4 millicarriers, every fifth  8 early slips, clock lock
                                symbol a preamble, loops closed at       at 24, carrier lock at 26,
                                symbol 14 with the window 5.8 samples    held delay 0.11 samples
                                late, 100 symbols, phase bound off
``loop_track_turn_guard``       -100 ppm, window 3,485, 12 dB per pilot, Slope turned once at the
                                loops closed at symbol 16, 60 symbols,   reference, 8 early slips
                                seed 1, phase bound off                  and no late one, no
                                                                         clock lock, no jump
                                                                         update, carrier lock at 44
``loop_track_jump``             60 ppm, 3 millicarriers, signal half a   2 jump updates (both
                                sample later from symbol 40, 80          parts), both locks kept,
                                symbols, phase bound off                 held delay -0.006 samples
``loop_track_jump_6m``          6 MHz mode, -40 ppm, signal 0.375        2 jump updates, clock lock
                                sample earlier from symbol 35, 70        at 8 and kept
                                symbols, phase bound off
``loop_track_fraction``         Signal 0.25 sample late from the start,  Rate error 0.15 ppm, held
                                4 millicarriers, 46 dB per pilot         delay 0.25 samples
``loop_track_fraction_ppm``     20 ppm, signal 0.4 sample late, -3       Rate error 0.48 ppm, 1
                                millicarriers, 46 dB per pilot           late slip
``loop_track_fraction_100ppm``  100 ppm, signal 0.3 sample early, 5      Rate error 0.23 ppm, 1
                                millicarriers, 46 dB per pilot           late slip
``loop_track_restart_fraction`` -20 ppm, signal 0.45 sample late at      Rate error 0.27 ppm, both
                                the start and after a restart at symbol  locks regained at 37
                                30, 46 dB per pilot
``loop_track_jump_split``       60 ppm, half a sample later at symbol    2 jump updates, rate error
                                40, three quarters in its window and     0.70 ppm, both locks kept
                                the rest in the next, 46 dB per pilot
``loop_track_jump_split_late``  -30 ppm, the same jump with a fifth in   2 jump updates, rate error
                                the window of symbol 40, 46 dB per pilot 0.79 ppm, both locks kept
``loop_track_stop``             20 ppm, the input stops after the        No post for the last
                                window of symbol 29                      decision, no assertion
``loop_track_jump_cpe``         Window 187,077 (centroid 277 bins off),  Largest CPE step after the
                                20 ppm, half a sample later at symbol    carrier lock 44 (bound
                                40, 46 dB per pilot                      1,024)
``loop_track_jump_cpe_early``   The same window, -20 ppm, half a sample  Largest CPE step 55
                                earlier at symbol 40
``loop_track_preamble_settle``  20 ppm, signal 0.3 sample late, loops    Rate error 0.20 ppm, clock
                                closed at symbol 4, every sixth symbol   lock at 11
                                a preamble (one between the first hold
                                and the settling update)
``loop_track_held_jump_late``   Window 187,077, signal 0.49 sample late, Held delay 0.49 samples,
                                half a sample later at symbol 40, 46 dB  largest CPE step 63
                                per pilot
``loop_track_held_jump_early``  The same window, 0.49 sample early, half Largest CPE step 78
                                a sample earlier at symbol 40
``loop_track_held_jump_gi128``  As ``loop_track_held_jump_late`` at GI   Largest CPE step 65
                                1/128
``loop_track_held_jump_skew``   Window 3,892, 0.49 sample early, half a  Largest CPE step 50
                                sample earlier at symbol 40
``loop_track_held_jump_6m``     6 MHz mode, window 187,077, 0.49 sample  Largest CPE step 55
                                late, 0.375 sample later at symbol 40
``loop_track_held_start``       Window 312, signal 0.48 sample late, 3   No jump update, rate error
                                millicarriers, 46 dB per pilot, the      0.61 ppm
                                front end holds continual pilot 2016
                                (span 1800) from the pass of symbol 30
``loop_track_held_toggle``      The same with the hold on and off in     No jump update, rate error
                                turn from the pass of symbol 30          0.46 ppm
``loop_track_held_end``         The same hold up to the pass of symbol   No jump update, rate error
                                30                                       0.66 ppm
``loop_track_held_low_start``   As ``loop_track_held_start`` with span   No jump update, rate error
                                810 held, in the lower half              0.15 ppm
``loop_track_held_low_end``     As ``loop_track_held_end`` with span 810 No jump update, rate error
                                                                         0.31 ppm
``loop_track_held_low_toggle``  As ``loop_track_held_toggle`` with span  No jump update, rate error
                                810                                      0.17 ppm
``loop_track_held_half_toggle`` Span 1740, signal 0.48 sample early, -3  No jump update, rate error
                                millicarriers, the hold changing every   0.71 ppm
                                third pass from the pass of symbol 20
``loop_track_restart_stale``    As ``loop_track_restart``, the pass of   Both runs match the model
                                the symbol framed before the restart
                                sent after it
``loop_track_preamble_tone``    Window 312, 20 ppm, 3 millicarriers,     θ reaches 2,941 in 7
                                every sixth symbol a preamble, a tone    updates, rate error
                                2.37 times a pilot on CP 96 turning 3/8  1.03 ppm
                                turn a symbol, phase bound off
``loop_track_restart_tone``     The tone with a restart at 30, -20 ppm,  θ reaches -2,938, rate
                                every seventh symbol a preamble          error 1.06 ppm
``loop_track_held_toggle_tone`` Window 312, 40 symbols, the hold of      4 jump updates with
                                2016 on and off every five passes from   position steps, one slip
                                pass 4, a tone of 1.5 times the pilot    each way, largest CPE step
                                amplitude on continual pilot 2424 (span  664, rate error 2.18 ppm
                                2208), 3/8 turn a symbol                 (tone alone 649 and
                                                                         2.04 ppm, hold alone 12
                                                                         jump updates)
``loop_track_preamble_first_``  Window 312, 40 symbols, pass 0 a         One carrier restart, 2
``tone``                        preamble, a tone 10 dB above a data cell jump updates, largest CPE
                                on continual pilot 3504 (span 3288),     step 487, rate error
                                1/4 turn a symbol                        3.45 ppm (tone alone 68
                                                                         and 1.04 ppm)
=============================== ======================================== ===========================

The multi-sample walk brings the clock lock up to 8 updates earlier after a long walk than
the walk of one sample per symbol. The carrier start takes the frequency at once, so the
carrier flag comes at the fourth update after it. In ``loop_track_slips`` the abrupt change
of 200 ppm is taken by two pairs of jump updates before the clock flag clears, and the loop
then pulls in as usual. The rate error of the split jumps comes from the position steps,
which scale the slope to samples with U while this pilot set has about 27,690 slope units
per sample, so the jump is taken out 2% too far and the loop pulls the rest back. The
phase-error bound held in every test that keeps it on. In the two tests with a tone the
power rule keeps the tone's pilot in some symbols, and although the consistency test leaves
it out of the CPE sum, its two pairs enter the coarse sums, which then turn the framed slope
by a whole turn in about every eighth symbol. These two tests are listed as known issues. In the tests of a held jump the held
delay and the jump have the same sign, so the windows of symbols 40 and 41 sit about a whole
sample from the signal (0.86 sample in the 6 MHz mode). The loop is tested here against a
plant model of the pilot stream only. Its timing against the probe pass and the front end
is tested by the top-level automatic tests.
