Channel estimator datapath
--------------------------

In frequency-only mode (``cfg.est_2d`` = 0) the channel estimator works on one symbol at a
time. In two-dimensional mode the scattered pilots of neighbouring symbols are first
interpolated in time, and the same frequency interpolation then runs on a grid of Dx
carriers (section `Two-dimensional grid`_). Each drained cell is derotated by the symbol's common phase error and window-offset
ramp, the scattered pilots of the symbol give least-squares estimates on a grid of Dx·Dy
carriers (48 at GI 1/64, 96 at GI 1/128), and a 16-tap polyphase filter interpolates the
grid to every carrier after the grid has been centred on the channel's delay range. The
pilots of the span margins take part wherever the signal continues past the tuning window.
Cells wait in a look-ahead line until the pilots their filter needs have arrived. The noise
variance of each group of 48 span carriers is a running average of continual-pilot
residuals and leave-one-out residuals of the symbol's own pilots. Every
step below is exact integer arithmetic, and a model that follows it reproduces every output
field bit for bit.

Notation: rnd_s(x) divides by 2^s and rounds half away from zero, sat_N(x) clamps x to the
N-bit signed range and mod is the non-negative remainder. A phase p is in turns times 2^16
and is taken mod 2^16. The span index of a cell is s, its bin is m = s - 1800 and its
absolute carrier is k = k0 + s with k0 = ``cfg.window_start`` - 96.

Ports
~~~~~

The ports of ``cpd_est`` are listed in the following table.

============ ======================== ==========================================================
Port         Modport                  Use
============ ======================== ==========================================================
``clk``      input                    Clock
``rst_n``    input                    Datapath reset, synchronous, active low
``cfg_bus``  ``cpd_cfg_if.est``       Window, Kmin, Kmax, notches, mode, filter class and
                                      ``meas_status.delay_spread`` in, ``est_status`` and
                                      ``est_events`` out
``cells``    ``cpd_cell_if.snk``      Drained cells in span order, descriptor on every cell
``arrive``   ``cpd_class_if.est``     Class stream of the drained symbol
``emit``     ``cpd_class_if.est``     Class stream of the emitted symbol (two-dimensional
                                      mode), held idle in frequency-only mode
``out``      ``cpd_est_if.src``       Cells with their estimate and noise variance
``cir``      ``cpd_cir_if.est``       Pilot grid of each data symbol to the CIR slot
``dc``       ``cpd_dc_if.est``        Hold terms of each symbol in, DC reports of the held
                                      pilot out
============ ======================== ==========================================================

Symbol control
~~~~~~~~~~~~~~

The estimator core handles one symbol at a time. It takes its cells from the symbol timeline
(section `Two-dimensional mode`_) through a register stage (section `Timeline interface`_),
and the timeline passes the drained cells through in frequency-only mode. For each arriving
data symbol the timeline requests the class stream with ``req_lmod`` = ``desc.lidx`` mod 4,
``req_gi128`` = ``desc.gi128`` and ``req_rc_enable`` = ``desc.rc_enable``, and joins the
two streams: a cell and its class entry are taken together, and their span indices must
match. A preamble symbol requests no
class stream. The core accepts a first cell only when every cell of the previous symbol has
left on ``out`` and its noise residuals have been applied (a few clocks later), and, after
the datapath reset, once the 20-clock remainder k0 mod 96 has been computed. The symbol's
settings are taken from that first cell's descriptor, and the cell itself is taken a clock
later, because the units clear their symbol state from registered copies of the start. A cell without ``first`` that arrives
while no symbol is open is taken and dropped.

The core's input pipeline (derotation and least-squares estimate, six stages) takes a cell
only against a credit and never stalls. Its eight credits cover the six stages and an
eight-entry result queue, from whose head a cell enters the look-ahead line and its grid
event goes to the writer. A cell that waits for the line or the writer waits at the queue
head, and the input pauses once the credits are used. The checker ``cpd_est_front_chk``
asserts that the credits in use equal the cells in the stages and the queue, that no cell is
taken without a credit and that the queue never overflows or pops empty.

A cell leaves once the grid entries its filter needs are written, which is at most 8·P + P
cells after it arrives, or 17·P cells at a predicted span end. Next to a replaced pilot
(section `Pilot outliers`_) both bounds grow by 2·P. The cells ahead of the tenth grid pilot
of a segment wait for that pilot (section `Segment-end screen`_), at most 10·P cells. The look-ahead line holds
1,024 cells in two single-port RAM banks (even and odd entries), so a read and a write
proceed every clock. The gap between two symbols is the look-ahead in use plus the writer's
time at the span ends: about 850 clocks at GI 1/64 with span-end prediction, 450 clocks
without it and 820 clocks at GI 1/128, with the output always ready. The symbol's settings are given in the
following table.

=============== ==========================================================================
Setting         Value
=============== ==========================================================================
Dx              12 when ``desc.gi128`` = 0, 24 otherwise
P               Dx for a symbol estimated in two dimensions, else Dx·4 (48 or 96)
c (class)       min(``cfg.man_fclass``, 3) when ``cfg.fclass_force`` = 1, else the
                measured class of section `Filter class`_
tau             (Ng/8)·(4 - c) samples with Ng = 64 or 32, so 32, 24, 16, 8 or 16, 12, 8, 4,
                and four times that at P = Dx
g0 (grid phase) (k0 - Dx·(l mod 4)) mod P with l = ``desc.lidx``
=============== ==========================================================================

``est_status.fclass`` holds c of the last symbol started. ``est_events[EV_FLUSH]`` is given
with the timeline's status.

Rotator
~~~~~~~

Three rotators share one definition. A rotation of the 18-bit pair (x_I, x_Q) by phase p
gives (y_I, y_Q) = x·exp(+j·2·pi·p/2^16) as follows.

1. Split p into the quadrant a = p[15:14], the index n = p[13:6] and the residue r = p[5:0].
2. Read S[n] and S[256 - n] from the table S[i] = round(2^16·sin(i·pi/512)), i = 0 to 256
   (S[256] = 65536).
3. With t = 25736·r, correct to C = S[256 - n] - ((t·S[n] + 2^27) >> 28) and
   D = S[n] + ((t·S[256 - n] + 2^27) >> 28).
4. Map the quadrant: (c, d) = (C, D), (-D, C), (-C, -D) or (D, -C) for a = 0, 1, 2 or 3.
5. y_I = sat_18(rnd_16(x_I·c - x_Q·d)) and y_Q = sat_18(rnd_16(x_I·d + x_Q·c)).

A rotation by p = 0 returns its input unchanged. The table is generated by
``scripts/gen_est_filters.py`` into ``cpd_est_sine_rom.sv``.

Input derotation
~~~~~~~~~~~~~~~~

Every cell Y of a data symbol is rotated by

   p_in = -(``desc.cpe`` + 16·((w·m) mod 4096))

which removes the common phase error and the phase ramp exp(+j·2·pi·w·m/4096) that a
window placed w samples late puts on bin m. The result Y' is the cell that leaves on
``out.i`` and ``out.q``. Cells of a preamble symbol are not rotated.

The offset w is ``desc.woff`` in manual mode. In automatic mode it is ``desc.woff`` + B,
where B = Ng/16 is the back-off that the framer rotates out of the window (4 at Ng = 64 and
2 at Ng = 32, from the symbol's own ``desc.gi128``). The channel of an automatic symbol then
sits at delay B, as behind a plain window with a back-off of B in manual mode, and a window
that runs up to B samples late still keeps the first path inside the class-0 delay band.
Every symbol of a run gets the same B, so the pilots that the two-dimensional mode mixes
share one timing reference. The same w is used for the pilots of the arriving symbol in the
two-dimensional mode.

Segments and pilots
~~~~~~~~~~~~~~~~~~~

A span cell of a data symbol is live when Kmin <= k <= Kmax and k is outside every enabled
notch. This holds anywhere in the span, so the margins belong to a segment wherever the
signal continues past the tuning window. A segment is a maximal run of live cells from a to
b. The estimator decides the signal range from its own compare of k against
``cfg.kmin``, ``cfg.kmax`` and the notches, because the class of every margin cell is
``CLS_MARGIN``.

A segment border is an edge pilot when its carrier is k = Kmin, k = Kmax, k = start - 1 or
k = stop + 1 of an enabled notch, in the window or in a margin. Inside the window these are
exactly the live cells of class ``CLS_EDGE``. The two span ends (s = 0 and s = 3599) are
borders without a pilot when the signal continues past them.

Cell s is on the grid when (s + g0) mod P = 0. Its grid index is q(s) = (s + g0) div P,
and grid point n lies at span position pos(n) = n·P - g0. A live cell on the grid is a
pilot of the symbol. Inside the window its class is ``CLS_SP``, or ``CLS_CP`` or
``CLS_EDGE`` where those fall on the grid. In a margin the class stream's ``sign`` carries
r_k of the same pilot positions (see the pilot generator's datapath section). Off-grid
continual pilots take no part in the interpolation.

The least-squares estimate at a pilot or an edge pilot is

   L = sgn·rnd_17(56174·Y')

for each of I and Q, with sgn = -1 when the class stream's ``sign`` is 1 and +1 otherwise.
56174 is 3/7 scaled by 2^17, so L has the scale of the cell.

Grid sequence
~~~~~~~~~~~~~

Each segment is interpolated from its own grid sequence, so no filter reaches across a notch
or past the span. Let q_f be the first grid index with pos(q_f) >= a and q_l the last
with pos(q_l) <= b (q_l = q_f - 1 when the segment holds no grid point). The sequence holds
8 + R + 8 entries for grid indices q_f - 8 to q_l + 8, where R = q_l - q_f + 1 is the number
of grid pilots in the segment. Each entry is a complex value rotated by

   p_c(x) + v

with p_c(x) = 16·((tau·(x - 1800)) mod 4096) at its position x, which centres the channel's
delay range on zero. For the R pilots v = 0 and the value is L. The 8 entries on each side
outside the segment are virtual points. A virtual point at x takes the value of the side's
anchor A at x_A and continues the channel's phase slope from it, with

   v = (S·d + 2^21) >> 22

where d is the distance abs(x - x_A) in carriers, S is the side's phase slope per carrier in
units of 2^-22 of a phase step, and >> rounds towards minus infinity. A flat channel or a
pure delay is therefore continued exactly. The anchors are chosen in the order given in the
following table.

============ ========================================================================
Anchor       First available of
============ ========================================================================
Left         L of the edge pilot at a, L at pos(q_f), L of the edge pilot at b, zero
Right        L of the edge pilot at b, L at pos(q_l), L of the edge pilot at a, zero
============ ========================================================================

Two kinds of pilot are known to carry a disturbance and are excluded from the anchors and
phase steps: the held pilot of section `Held pilot`_, which carries the tuner DC, and at
P = Dx every continual pilot on the grid (section `Two-dimensional grid`_), which can carry
an ingress tone. Both are replaced without the tests of section `Pilot outliers`_. An
excluded candidate is skipped, and where L at pos(q_f) is skipped for that reason in a
segment with R >= 2, L at pos(q_f + 1) takes its place (L at pos(q_l - 1) for the right
side), whether or not that pilot is excluded as well. An edge pilot on the grid is the grid
pilot at the same position, so a held edge pilot at a with pos(q_f) = a also gives the left
anchor to pos(q_f + 1). x_A is the position of the pilot taken.

When the segment holds R >= 2 grid pilots, the slope is S = theta·K. Here theta is the
side's phase step per grid interval (signed, turns·2^16) and K = round(2^22/P), which is
87381 at P = 48 and 43691 at P = 96. theta is the angle of a sum of pilot pair products,
taken over the first min(R, 5) pilots L_1, L_2, ... for the left side and over the last
min(R, 5) pilots for the right side, each as screened (section `Segment-end screen`_),
and the anchor at pos(q_f) or pos(q_l) is also read as screened. For the left side the sum is u = sum of
L_i·conj(L_(i+1)) over consecutive pairs, so theta is the phase advance going left. For the
right side the sum is the conjugate of the same expression over the last pilots, so theta is
the phase advance going right. A pair that contains an excluded pilot is left out of the
sum, and the pilots taken stay the same. Each product and sum is exact (40-bit I and Q), and
theta = 0 whenever u = 0, which is the case when every pair of a side contains an excluded
pilot (for example R = 2 with one excluded pilot, or R = 3 with the excluded pilot in the
middle).

A segment with R < 2 is too short for pairs on the grid, but its edge pilots and grid
pilots are all pilots at known positions. Its two anchors from the table above are then its
first and last pilot other than an excluded pilot, at a distance D = x_right - x_left
carriers. With u = L_left·conj(L_right), the left side takes phi = angle(u) and the right
side phi = angle(conj(u)), each from the CORDIC below (phi = 0 when u = 0), and

   S = sgn(phi)·floor(abs(phi)·2^22 / D)

so phi, the phase advance over D carriers going outwards, is spread over the carriers of
that distance. When D = 0 (a single pilot) or the segment holds no pilot, S = 0. Note that
the angle over D carriers is ambiguous for a raw channel delay above 2048/D samples, which
is the same limit that the grid pairs have at D = P.

The angle of u = (X, Y) comes from a vectoring CORDIC. If X < 0, (X, Y) is negated and
z = 32768, else z = 0. Then for i = 0 to 14: when Y >= 0, (X, Y) becomes
(X + (Y >> i), Y - (X >> i)) and z increases by A_i, otherwise (X, Y) becomes
(X - (Y >> i), Y + (X >> i)) and z decreases by A_i, where >> rounds towards minus infinity
and A_i = round(2^16·atan(2^-i)/(2·pi)) = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41,
20, 10, 5, 3, 1, 1. The angle is z mod 2^16, read as a signed value.

The writer of the sequence holds the first pilots of a segment until the tenth arrives or
the segment ends, then screens the first five, computes the left step (16 clocks) and
writes the left virtual points and the held pilots. At the segment end it screens the last
five and does the same for the right side. A screen and its pair sum take about 42 clocks
per side. A segment with R < 2 is not screened and adds a serial division of 38 clocks to
each side instead. The input pipeline waits while the writer is busy, which costs about
130 clocks per segment and about 120 clocks per segment with R < 2. The span-end prediction (next section) runs beside the
writer and does not stall the input pipeline.

Segment-end screen
~~~~~~~~~~~~~~~~~~

The anchors and phase steps of a segment's sides are read from its edge pilots and from its
first five and last five grid pilots, so a disturbed pilot there would reach every virtual
point of its side, and with them the outlier rule's own predictions. Before a side is
formed, these pilots are therefore screened with a short prediction from the pilots further
inside the segment.

Let L_1 to L_R be the values L of the segment's grid pilots in ascending span order, before
the centring rotation. The prediction of pilot n from the three pilots on its inner side is

   W_I = sat_18(rnd_14(sum over t of (c_t,I·L_I(n + e·t) - c_t,Q·L_Q(n + e·t))))
   W_Q = sat_18(rnd_14(sum over t of (c_t,I·L_Q(n + e·t) + c_t,Q·L_I(n + e·t))))

for t = 1 to 3, with e = +1 and c_t = h_t(96) for the first pilots (prediction from above)
and e = -1 and c_t = conj(h_t(96)) for the last pilots (prediction from below), where h is
the table below. Its error energy is F_n = D_I^2 + D_Q^2 with D = L_n - W. Both F and W are
always taken from the values as received, never from a screened one.

1. Pilot n with n <= min(R, 5) and n + 5 <= R is flagged at the left side when, with e = +1,
   F_n > 64·max(F_(n+1), F_(n+2)) and F_n > (W_I^2 + W_Q^2) >> 2.
2. Pilot n with n >= R - 4 and n >= 6 is flagged at the right side when, with e = -1,
   F_n > 64·max(F_(n-1), F_(n-2)) and F_n > (W_I^2 + W_Q^2) >> 2.
3. An edge pilot that anchors a side of a segment with R >= 5, d carriers outside the
   nearest grid pilot of the segment (0 < d < P), is predicted from the three grid pilots
   nearest it with the fine phase f = 96·d/P: W = sum over t of h_t(f)·L_t for the left
   side and W = sum over t of conj(h_t(f))·L_(R+1-t) for the right side, for t = 1 to 3,
   rounded and saturated as above. With F = D_I^2 + D_Q^2, D = L - W of the edge pilot, it
   is flagged when F > 64·max(F_1, F_2) (left side) or F > 64·max(F_R, F_(R-1)) (right
   side), with the errors of rules 1 and 2, and F > (W_I^2 + W_Q^2) >> 2.

A pilot flagged at a side takes its W as its screened value for that side, and every other
pilot is its own screened value. The left anchor and left phase step read the screened values
of the left side, the right anchor and right phase step those of the right side, so in a
segment with R < 10 a pilot can read differently at its two sides. A flagged edge pilot
gives up its side's anchor, and the side takes the anchor that it would take without an edge
pilot, the screened value of the nearest grid pilot at that pilot's position. An edge pilot
on the grid (d = 0) is that grid pilot, and the anchor reads its screened value. A held edge
pilot anchors no side (section `Grid sequence`_), so rule 3 does not predict it. The sequence entry of a
pilot is formed from its value as received in every case. A pilot flagged at the left side is
replaced by the outlier rule without its tests (section `Pilot outliers`_). A pilot flagged
at the right side is left to the rule's tests, because the writer has passed the last pilots
to the rule before the segment end is known, and by then its right side has been formed from
screened values.

Row f of the table h (f = 0 to 96, three complex taps, 18-bit signed with 14 fraction bits)
is the complex least-squares predictor of exp(-i·omega·f/96) from exp(i·omega·(t - 1)),
t = 1 to 3, over 801 points spread evenly from -0.3984375·pi to 0.0234375·pi, with a ridge
of 10^-7·801. Row 96 is given in the following table.

===== ============== ==============
t     Real           Imaginary
===== ============== ==============
1     36657          24493
2     -16568         -39999
3     -3017          15166
===== ============== ==============

The rows are generated by ``scripts/gen_est_outlier.py`` into ``cpd_est_screen_rom.sv``.
The band is that of the outlier rule before centring. The centring rotation turns
consecutive grid points by 16·tau·P = 6144·(4 - c) mod 2^16, which is the same at both
guards and at P = Dx, so the band before centring is the same for every class, guard and
mode. The conjugate coefficients predict from the other side over the same band. Three taps
keep the left screen within the first ten pilots, which the look-ahead line can hold at
P = 96. The prediction from row 96 has a worst error of -19.4 dB in the band and raises
white noise by 11.8 dB, so a clean channel stays far below the second bound. A flagged edge
pilot is not replaced by its own W, because W carries that noise into every virtual point
of the side, while the nearest grid pilot carries the noise of a single pilot.

Span-end prediction
~~~~~~~~~~~~~~~~~~~

A single continued path cannot follow a channel with a strong echo over the eight virtual
points, and at a span end no edge pilot anchors them. So at GI 1/64 (P = 48) with class
c = 0, a side whose border is a span end without an edge pilot, and whose segment holds
R >= 14 grid pilots, takes its virtual points from a fixed linear predictor instead. Every
other side uses the phase-slope continuation above.

Let C_n (n = 0 to 13) be the 14 grid pilots nearest that span end, counted inwards
(C_0 at pos(q_f) on the left side, at pos(q_l) on the right side), each taken as its
sequence entry after the outlier rule of section `Pilot outliers`_. That entry is L rotated
by p_c with v = 0, or its replacement V when the pilot is an outlier. The virtual point t grid intervals
beyond C_0 (t = 1 to 8, outwards) is

   V_t = sat_18(rnd_12(sum over n of B[t][n]·C_n))

for I and Q separately, and it is stored as it is, without a further rotation. It takes the
place of the continued virtual point at the same grid index. B[t][n] is a
16-bit signed coefficient with 12 fraction bits. It is generated by
``scripts/gen_est_filters.py`` into ``cpd_est_pred_rom.sv`` (address 16·(t - 1) + n). Row t
is the least-squares predictor of exp(-j·omega·t) from exp(j·omega·n), n = 0 to 13, over 801
points spread evenly across the band of class 0 (omega up to 0.7734375·pi per grid
interval), plus the two points omega = +-0.75·pi whose squared errors carry the weight 1000
each, with a ridge of 10^-7·801.
Those two points are where a channel without delay lies after class-0 centring, so a flat
channel is continued almost exactly. The largest coefficient is about 6.6.

The predictor takes the pilots as they leave the outlier rule, so a replaced pilot is read
with its final value. It starts when the fourteenth pilot of a predicted left side has left
the rule, or when the first continued point of a predicted right side has, and computes
the eight points in 14 clocks each, each written to the bank a clock after its last
product. The bank entries of that side are withheld from the filter until the predicted
points have been written over the continued ones.

Pilot outliers
~~~~~~~~~~~~~~

A narrowband disturbance on a grid pilot, for example an ingress tone on a continual pilot
in the symbols where it lies on the grid, would be spread by the filter over 16 grid
intervals. Such a pilot is detected by a prediction from the entries before it, when its
prediction error stands out from those of the two pilots before it and from the predicted
value itself. It is then replaced by an interpolation from the entries on both sides.

Let T_j be the entries of a segment's grid sequence with the virtual points of the
phase-slope continuation on both sides (j = 0 for the first left virtual point), so that
the R pilots are j = 8 to 7 + R. The rule runs on this sequence also where a side is
predicted, and the span-end prediction reads its pilots only after the rule. A tone on a
pilot therefore enters a predicted virtual point only when neither the rule nor the screen
of section `Segment-end screen`_ replaces it. For every pilot the prediction from the eight
entries before it is

   U_I = sat_18(rnd_14(sum over t of (a_t·T_I(j - t) - b_t·T_Q(j - t))))
   U_Q = sat_18(rnd_14(sum over t of (a_t·T_Q(j - t) + b_t·T_I(j - t))))

for t = 1 to 8, with the complex coefficients a_t + i·b_t of the symbol's class c, and its
error energy is E_j = D_I^2 + D_Q^2 with D = T_j - U. Only the entries as formed are used,
never a replaced value. A pilot with j >= 10 is an outlier when both

   E_j > 64·max(E_(j-1), E_(j-2))   and   E_j > (U_I^2 + U_Q^2) >> 2

hold. Its entry is then replaced by

   V_I = sat_18(rnd_14(sum over t of (f_t·T_I(j + t) - g_t·T_Q(j + t))))
   V_Q = sat_18(rnd_14(sum over t of (f_t·T_Q(j + t) + g_t·T_I(j + t))))

for t = -8 to -1 and t = 1, 2, with the complex coefficients f_t + i·g_t of the symbol's
class c. V is taken from the entries as formed as well, except where an entry T(j + t) is
replaced without the tests (below). Such an entry is known to carry a disturbance, for
example a tone on a continual pilot of the Dx grid, and another replacement within eight
entries of it would otherwise carry that disturbance on. An entry with t < 0 that is replaced
without the tests is read as its own V. Where entry j + 1 or j + 2 is replaced without the
tests, V leaves that entry out and is formed by the same two sums over the taps of a shorter
row, chosen as given in the following table. Every segment ends in eight virtual points, so
entries j + 1 and j + 2 always exist, and only a pilot among them can be replaced.

============================= ===================== ==========================================
Replaced without the tests    Taps t                Coefficients
============================= ===================== ==========================================
Neither j + 1 nor j + 2       -8 to -1, 1 and 2     f_t + i·g_t of class c
j + 2 only                    -8 to -1 and 1        Row A of class c
j + 1 only                    -8 to -1 and 2        Row B of class c
Both                          -8 to -1              a_(-t) + i·b_(-t), the coefficients of U
============================= ===================== ==========================================

Continual pilots 780 and 804 of every block lie two entries apart at P = 12, so the
replacement of 780 takes row A, and the replacement of 804 reads that of 780 as its V. A
held pilot one or two entries below a continual pilot on the grid takes row B or row A.
Everything that reads the sequence afterwards (the span-end prediction, the filter, the
leave-one-out residuals and the grid export) sees V.

A pilot that the screen flagged at the left side is replaced by V whatever its E_j, at any j.
So are the held pilot (section `Held pilot`_) and, at P = Dx, every continual pilot on the
grid (section `Two-dimensional grid`_). These are the entries replaced without the tests.
Their E_j is still formed and serves the next two pilots as above. Apart from these pilots,
the first two pilots of a segment and every virtual entry are never replaced, and a segment
with R <= 2 is left as it is. The first two pilots and the pilots of the phase steps are
covered by the screen wherever the segment is long enough for it (R >= 6 for the first
pilot, R >= 10 for all five at each side).

A pilot with j >= 10 that meets the first bound but not the second is not replaced and is
marked as standing out. Such a pilot carries a disturbance too weak for the rule, for
example an ingress tone 10 dB below a data cell on a scattered pilot, and the filter passes
it to the cells around the pilot. The mark travels with the entry, with the level of its
E_j, and is read by the CP limit and the spread term of section `Noise variance`_. With white noise on the entries the first bound holds
with a probability of about 0.05%.

Row c of the coefficients is the complex least-squares predictor of exp(i·omega·0) from
exp(-i·omega·t), t = 1 to 8, over 801 points spread evenly from
max(-B_c, B_c - 0.421875·pi) to B_c, where B_c is the band of class c in the table of the
section `Interpolation`_, with a ridge of 10^-7·801. This is the upper part of the band,
where the channel lies after centring when its delay is within about half the centre delay
tau. The coefficients are rounded to 14 fraction bits (18-bit signed, the largest about 7.2)
and generated by ``scripts/gen_est_outlier.py`` into ``cpd_est_outlier_rom.sv``. Row c of
the replacement coefficients f_t + i·g_t is the complex least-squares interpolator of
exp(i·omega·0) from exp(i·omega·t), t = -8 to -1, 1 and 2, over the same 801 points and with
the same ridge, rounded to 14 fraction bits (18-bit signed, the largest about 0.8). The same
script writes them into ``cpd_est_outlier_fill_rom.sv``.

Rows A and B of class 0 are the complex least-squares interpolators of exp(i·omega·0) from
exp(i·omega·t) over their own taps, with the 801 points of class 0 and the same ridge,
rounded to 14 fraction bits (18-bit signed, the largest about 2.5). The script writes them
into ``cpd_est_outlier_cut_rom.sv``, taps t = -1 to -8 at addresses 0 to 7 and the later tap
at address 8, row A from address 0 and row B from address 16. The band of class c is that of
class 0 moved down by c·0.1875·pi, so the coefficient of class c at tap t is the class-0
coefficient, as a pair, rotated by p = (6144·c·t) mod 2^16 (section `Rotator`_). The
estimator forms the rows of the symbol's class at the symbol start.

For white noise on the entries, the difference between a pilot and its replacement carries
3.2 dB more noise than the pilot alone with the full row, 8.5 dB with row A, 11.9 dB with
row B and 20.3 dB with the prediction U. The worst in-band errors of these rows are -63.8,
-57.9, -53.0 and -39.7 dB. A pure echo channel gives nearly the same E at consecutive
pilots, and noise alone stays far below the second bound, so neither is replaced in the test
cases.

The writer applies the rule seven clocks after the centring rotation. At a predicted side the
continued virtual points pass the rule and are then dropped, and the predicted points are
written in their place. An entry that is not replaced is written to the grid bank then,
unless an earlier entry is still waiting. A
replaced entry waits until entry j + 2 has been formed, and the entries behind it wait with
it, so the cells near that pilot leave the look-ahead line up to two grid intervals later.
After an entry that is replaced without the tests, the writer issues each of the next three
entries at least seven clocks after the one before it, so that its V is in the history before
a later replacement reads it. This costs at most 21 clocks per such entry, and none where
the entries are a grid interval apart.

Held pilot
~~~~~~~~~~

The front end names the carrier near tuner 0 Hz that lies on the scattered-pilot grid of the
guard in use (h_j in section `Pilot at 0 Hz` of the front-end datapath), whether or not its
loop stops there, for every framed symbol, with the symbol's sequence number, the flag, the
carrier k_h, its distance δ from 0 Hz and the phase step per symbol for each guard
(section `Hold terms of a symbol` of the front-end datapath). These are the terms of the
word that advanced the symbol's own samples, and any tuner DC that the front end has not
yet removed lies on that carrier. The estimator writes each arrival of ``dc.term_valid``
into entry ``dc.term_seq`` mod 16 of a table of 16 entries, together with the full sequence
number. When the first cell of a data symbol arrives at the estimator, the entry at
``desc.seq`` mod 16 is copied into a queue of four entries, and the core takes the head of
the queue when it starts a data symbol. When the entry held another sequence number at the
arrival or was never written, the symbol is treated as if no carrier were held. When the
entry's flag is set, the held span cell is s_h = k_h - k0 if that lies from 0 to 3599, and
there is none otherwise.

The entry of σ is written when the front end reports the boundary of σ + 1, before any cell
of σ leaves the FFT, and it is replaced when the boundary of σ + 17 is reported. The
symbol arrives well before that, because its result leaves the FFT within about a symbol
period unless the output is stalled for many symbol periods. The core starts
data symbols in their order of arrival, and at most three are held while a fourth arrives
(section `Order of symbols`_), so the queue never overflows and its head is always the
starting symbol's entry. The datapath reset clears the table and the queue. A restart, a
flush and ``desc.flush`` leave both as they are, so the symbols that a restart flushes keep
their own terms. The terms therefore do not depend on how many preambles or lost symbols
lie between a symbol and the arrival that emits it, and a model gives every data symbol the
terms of its own window. Bound assertions check that every arriving data symbol finds its
entry and that every starting data symbol is the head of the queue.

A grid pilot at s_h is replaced by V in every symbol, whatever its prediction error, at
any j and in a segment of any length, as a pilot that the screen flagged (section `Pilot
outliers`_). It is not marked as standing out. Everything behind the rule sees V, so the held pilot never enters the
estimate, the leave-one-out residuals, the span-end prediction or the grid export. The held
pilot is also left out of the anchors and phase steps of its segment (section `Grid
sequence`_), so the virtual points that V reads next to a segment border carry no tuner DC
either. This holds for a held edge pilot as well.

A replacement is reported to the front end when the held carrier carries the symbol's own
scattered pilot, that is when (k_h - Dx·(l mod 4)) mod (Dx·4) = 0 with the symbol's k_h and
l = ``desc.lidx``, and when the slopes of the held pilot's segment are measured: its left
side has summed at least one pair for its phase step, or the segment has R < 2 and its two
anchors lie at different positions (D > 0). A segment with R >= 2 whose pairs all contain
an excluded pilot, or one with R < 2 and a single anchor, continues its virtual points
without a measured slope and therefore sends no report. Nor is a replacement reported when
entry j + 1 or j + 2 after the held pilot is replaced by the tests of section `Pilot
outliers`_, because V reads such an entry as formed and would carry its disturbance into the
report. The held data cells then keep the last report. An entry after it that is replaced
without the tests does not stop the report, because V leaves that entry out. In
frequency-only mode every replacement of the held pilot meets the first condition. In
two-dimensional mode the held carrier lies on the Dx grid of every symbol and is replaced in
each, but only every fourth symbol is reported. The report is a one-clock pulse on
``dc.report_valid``, with the entry as formed on ``dc.report_raw_i`` and ``dc.report_raw_q``
(T), the replacement on ``dc.report_fill_i``
and ``dc.report_fill_q`` (V), ``desc.seq`` of the symbol on ``dc.report_seq``, on
``dc.report_continual`` whether the held cell's class in that symbol is ``CLS_CP`` or
``CLS_EDGE``, on ``dc.report_distance`` the symbol's δ and on ``dc.report_turn`` the
symbol's step for its guard (P_32 when ``desc.gi128`` is set, else P_64). An edge pilot is
present in every symbol, so the front end takes it as a continual pilot. The pulse comes
when V is written, before the symbol's last cell leaves.

Held data cell
^^^^^^^^^^^^^^

When the held carrier is a scattered pilot, it carries a data cell in the other symbols,
and that cell holds the tuner DC that the front end has not yet removed. The core corrects
it by the DC of the last report. It keeps the terms of the last report it has sent since the
datapath reset, or since it last started a data symbol with ``desc.flush`` set, as listed in
the following table. The terms are those of the reported symbol, with its span cell s_h.

=========== ================================================================================
Term        Content
=========== ================================================================================
r           (T_I - V_I, T_Q - V_Q), each part limited to the 18-bit range by sat_18
σ           ``dc.report_seq``
σ_e         σ of the earliest report sent less than L symbols before σ since the same reset or
            flush, if there is one
U           (``dc.report_turn`` + G·k_c) mod 2^18, with G = 4096, or 2048 when the reported
            symbol's ``desc.gi128`` is set, and k_c = ``cfg.window_start`` + 1704
c_σ         ``desc.cpe`` of the reported symbol
e_σ         ``desc.exponent`` of the reported symbol
s_σ         s_h of the reported symbol
p_σ         p_c(s_h) of the reported symbol, with its own tau
n_σ         2^15 when the class stream's ``sign`` of the held cell is 1, else 0
=========== ================================================================================

The step on ``dc.report_turn`` is the held pilot's step against tuner 0 Hz, and it holds
the step of the window's centre carrier k_c, which is -G·k_c modulo a whole turn. U takes
that part out and is the step of the NCO offset alone, so a tuner DC steps by -U from one
symbol to the next against the bins of the transform, which are counted from k_c. The input
derotation turns the DC by -``desc.cpe``, and a cell of a symbol with block exponent e
carries it scaled by 2^-e. For a data symbol with sequence number m, c_m = ``desc.cpe``,
exponent e_m and held cell s_h, with d = e_σ - e_m, the correction is

   phi = (c_σ - c_m - p_σ + n_σ - ((((m - σ) mod 2^16)·U + 2) >> 2)) mod 2^16
   C   = sat_18(rnd_(14 - d)(38229·R))

for I and Q separately, where R is r rotated by phi (section `Rotator`_) and 38229 is 7/3
scaled by 2^14, the inverse of the least-squares scale. The report is current for symbol m
when n = (m - σ) mod 2^16 is below the lead L of the front end (4 in frequency-only mode, 8
in two-dimensional mode) and, where σ_e exists, (σ_e + L - σ) mod 2^16 is above n. Otherwise
an entry of σ or of a report before it may have been applied at a boundary after σ and at or
before m, so the DC of the cell is no longer that of the report. Reports of the held pilot
lie at least two symbols apart, because l mod 4 repeats only across a preamble, so at most
three reports precede σ within L symbols. When a current report is kept, abs(d) <= 2 and s_h
= s_σ, the cell at s_h whose class in the symbol is ``CLS_DATA`` leaves with ``out.i`` =
sat_18(Y'_I - C_I) and ``out.q`` = sat_18(Y'_Q - C_Q) in place of Y', and its noise value v
of section `Noise variance`_, with its spread term X, is doubled to min(2^32 - 1, 2·v)
before it is split into ``nvar`` and ``nvar_exp``. A v of 0 stays 0. The doubling covers the
error of the report, which carries the noise of a pilot and of its replacement. The estimate
of the cell is formed as for any other cell. Otherwise, while no report is kept, when it is
not current, when abs(d) > 2 or when the held cell differs, the cell is erased: it leaves
unchanged with ``nvar`` = 0 and ``nvar_exp`` = 0, so the equalizer gives it weight 0. The
block exponent of a steady signal can change by one from symbol to symbol, which the limit
of 2 covers, as for the noise states.

In frequency-only mode the report of σ measures the DC that holds until its entry applies at
σ + 4, and the report of σ + 4 already measures the DC after that step, so every data cell
on the held carrier is corrected by the DC in effect in its own symbol. In two-dimensional
mode an entry applies eight symbols after its report, and the reports between measure the
same DC. A frame whose length is not a multiple of 4 restarts l after its preamble, so two
reports can lie 1 to 3 symbols apart, and an entry then applies between a report and the
next one. The cells after that apply point are erased until the next report, because the
core cannot tell whether the front end dropped that entry. Note that the correction follows the last report sent, in the order in which the
core starts symbols, which is their order of arrival in both modes. Where the time-domain
loop of the front end runs while the carrier is held, the DC also falls between reports once
its gears have ended, by
about 0.8% a symbol at the reset ``DC_SHIFT`` of 12 in the 8 MHz mode, so the correction then
leaves up to about 2.4% (frequency-only) or 5.4% (two-dimensional) of the DC in the cell.
U takes the nominal symbol length. With a sampling-clock offset ε the DC of bin m turns
further by about m·ε·(4160/4096) turn a symbol, and a window step of the clock loop between
the report and the cell adds m/4096 turn a sample. A held carrier 50 bins from the centre
at 100 ppm is therefore corrected about 5.5 degrees off three symbols after its report,
which leaves about 10% of the DC in the cell.

When the held carrier lies 16 or more units of δ (1/128 carrier) from 0 Hz, the carrier on
the other side of 0 Hz, s_h - 1 when the distance is positive and s_h + 1 when it is
negative, carries part of the DC too, as much at half a carrier. A report does not measure
that part, so a cell there whose class in the symbol is ``CLS_DATA`` is erased as above, in
a data symbol with sequence number s, when no report has been sent since the datapath reset
or since the core last started a data symbol with ``desc.flush`` set, or when (s - σ_1) mod
2^16 < E, where σ_1 is the sequence number of the first report sent in that time. E is 12 in
frequency-only mode and 24 in two-dimensional mode, which covers the first three entries
that the front end applies (section `DC reports` of the front-end datapath). Closer to 0 Hz
that carrier is not erased, because the loop's corrections can move the distance across 0
between symbols. The distance is the symbol's own δ. A symbol with ``desc.flush`` set clears
the kept report and σ_1 before its own report, so the correction and the erasure start again
after a restart, a gap or a correction of l. In both modes the core starts data symbols in
their order of arrival.

Cells near 0 Hz
^^^^^^^^^^^^^^^

Where the time-domain DC loop of the front end runs, its estimate of the tuner DC is off by
an error that lies on the carriers next to tuner 0 Hz (section `Zone near 0 Hz` of the
front-end datapath). The front end names a zone of half-width z with ``term_zone`` in the
hold terms of each symbol, which the estimator keeps with the other terms of the symbol. In
a data symbol whose z is not 0, every cell whose class in the symbol is ``CLS_DATA`` and
whose carrier k satisfies abs(2048·(k - k_h) + δ) < 2048·z is erased as above: it leaves
unchanged with ``nvar`` = 0 and ``nvar_exp`` = 0. k_h and δ are the symbol's own terms, and
the carrier of span cell s is s + k0. When ``term_held`` is set the zone can hold the held
carrier, whose data cell is then erased like the others, so the rules of section `Held data
cell`_ change nothing there. A symbol whose terms are missing is treated as one with z = 0.
The pilots in the zone are used as everywhere else, and the held pilot is replaced as
always.

Interpolation
~~~~~~~~~~~~~

A live cell s in segment (a, b) has grid index q = q(s) and phase d = (s + g0) mod P. Its
16 taps are the sequence entries for grid indices q - 7 to q + 8. The filter row is taken
at the fine phase f = d·96/P (0 to 95): row f for f <= 48, and row 96 - f with the taps in
reverse order for f > 48. Each row holds 16 coefficients h_t in Q2.14 (16-bit signed). The
centred estimate is

   E = sat_18(rnd_14(sum over t of h_t·tap_t))

for I and Q separately, and the cell's estimate H is E rotated by -p_c(s). Row 0 is a single
coefficient 16384 on tap 7, so the estimate at a grid pilot is its own L. A cell that is not
live has the estimate 0.

At a live cell of class ``CLS_CP`` off the grid (d != 0) the estimate that leaves is
rnd_1(H + L) for I and Q separately, the mean of H and the pilot's own least-squares value
L. The equalized pilot is what the measurement unit compares with its reference for the
ingress flags, and its error holds the estimate error of H times the pilot boost 7/3. With
H alone a clean continual pilot at class 0 therefore carries the noise of its cell and about
as much again from H, and over the four cells of a measurement period a single pilot can
stand 10 dB above the data cells of its group. The mean halves the amplitude of both parts,
about 6 dB of power, and a tone on the pilot still leaves half its amplitude in the error.
The CP residual of section `Noise variance`_ compares L with H, not with the mean.

The coefficients are generated by ``scripts/gen_est_filters.py`` into
``cpd_est_coef_rom.sv``. Row f is the least-squares interpolator for the point f/96 of a
grid interval from taps at -7 to +8, over the delay band given in the following table, with a
ridge of 10^-7, rounded to 14 fraction bits. The band of class c is 0.75·((4 - c)/4 + 1/32)
of pi, the half-width of the centred delay range as a fraction of the grid's alias
half-period, which is the same for both guards.

===== ================== ============================ ===================================
Class Band (of pi)       Delays covered, GI 1/64      Worst in-band error of the rows
===== ================== ============================ ===================================
0     0.7734375          -1 to 65 samples             -48.1 dB
1     0.5859375          -1 to 49 samples             -69.4 dB
2     0.3984375          -1 to 33 samples             -68.0 dB
3     0.2109375          -1 to 17 samples             -73.2 dB
===== ================== ============================ ===================================

At GI 1/128 the delay ranges are halved.

Noise variance
~~~~~~~~~~~~~~

The noise variance of a cell is measured inside each data symbol from the residuals of its
own pilots, so it contains whatever disturbs a data cell there: noise, ingress and the error
of the estimate. Comparisons across symbols are not used, because the common phase error
measured per symbol wanders between symbols. Each residual e estimates sigma^2 in the
squared units of the symbol's cells. Residuals update a running average per group of 48 span
carriers (g = s div 48, 75 groups) and one global running average, and every cell reads both.

Two kinds of residual are taken, in ascending span order, from the live cells of a data
symbol.

1. Grid residual. At a live cell on the grid (d = 0) the filter taps tap_0 to tap_15 are
   the sequence entries for grid indices q - 7 to q + 8, so tap_7 is the pilot itself.
   Two leave-one-out predictions of tap_7 are made from the other taps with the rows
   lambda of the following table, each as

      U = sat_18(rnd_14(sum over t of lambda_t·tap_t))

   for I and Q separately. With D = tap_7 - U, the residual of a row is
   e_x = min(2^32 - 1, ((D_I^2 + D_Q^2)·K + 2^15) >> 16), and the cell's residual is the
   smaller of the two. A grid pilot gives no residual when its window reaches past a span
   end inside its own segment, that is when s < 7·P and every span cell from 0 to s is
   live, or when s > 3599 - 8·P and every span cell from s to 3599 is live.
2. CP residual. At a live cell of class ``CLS_CP`` off the grid (d != 0) the residual
   compares the pilot's least-squares value L with the cell's interpolated estimate H of
   section `Interpolation`_. With D = L - H,
   e = min(2^32 - 1, ((D_I^2 + D_Q^2)·356807 + 2^15) >> 16).

The rows and scales are given in the following table.

========= ============================================================== ======================
Row       Taps lambda (Q2.14, tap 7 is 0)                                K by class 0, 1, 2, 3
========= ============================================================== ======================
Full      Row 49 of the class, least-squares prediction over the class   56399, 76029,
          band                                                           141920, 212781
Near      Row 50 of the class, least-squares prediction over the lower   67895, 75080,
          band edge up to 2·0.2109375·pi above it, and its mirror image  139621, 210641
========= ============================================================== ======================

Where the signal continues past a span end, the taps of a window past it are virtual
points that continue a single path. With a strong echo the leave-one-out rows would then
report the error of that continuation rather than of the cells, and the global average
would carry it far into the span. At a border inside the span, such as an edge pilot or a
notch, the residuals are kept, because they are the only measurement of the error of the
cells next to that border. An edge pilot on span cell 0 or 3599 makes no difference to the
rule.

K is round(2^16·(49/9)/(1 + G)) with G the sum of the squared taps. A pilot least-squares
value carries (3/7)^2 of the cell noise, and a leave-one-out residual carries it 1 + G
times, so e is unbiased for white noise. The full row alone would report the interpolation
error of a clean channel near the class band edge, where a channel after centring usually
lies. The near row is accurate there and the full row everywhere else in the band, so the
smaller of the two keeps a clean channel clean and still sees an echo that only the full row
predicts. A leave-one-out residual cannot see an echo beyond the guard, because the grid
aliases it. The CP residuals see it, since the CPs lie between the grid points like the data
cells. The rows are generated by ``scripts/gen_est_filters.py`` into
``cpd_est_coef_rom.sv`` with a ridge of 10^-7 over 801 band points, like the filter rows.

A state is either empty or holds a 32-bit value v with its own exponent E_v, the block
exponent of the symbol that last wrote it. A group state also holds a mark (below). Read for
a symbol with exponent E, with d = E_v - E, a state counts as empty when abs(d) > 2 and
otherwise gives the aligned value min(2^32 - 1, v·4^d) for d >= 0 or v >> (-2·d) for d < 0.
The states and R are empty after the datapath reset. No state is rescaled when a symbol
starts.

Each residual e of a symbol with exponent E updates two states and stamps both with E.

============== ========================================================================
State          New value, from the aligned old value v
============== ========================================================================
Group s div 48 v' = v + ((e - v) >> 2)
Global         v' = v + ((min(e, 4·v) - v) >> 4)
============== ========================================================================

An empty group state takes v = G_e, the aligned global state as it stands before the
residual, or v = 0 while the global state is empty. Its first residual therefore moves it a
quarter of the way from the global level. A group with one residual a symbol or less would
otherwise hold a single residual, up to several times the noise, for many symbols. The
residuals that start the global state (below) move their groups a quarter of the way from
0, so a tone on one of the first pilots after the datapath reset reaches its group as in
any later symbol, and a noise residual leaves its group below the global state.

Here >> on a signed difference rounds towards minus infinity. The global average limits each
residual to four times its value, so a single ingress tone moves it by about 0.75 dB a
symbol while it lowers its own group fully.

A CP residual above 16·R, with R the CP reference below as it stands before that residual,
is left out of the global state, while its group state and R still take it. Such a residual
is a narrowband disturbance on its pilot, and even limited to four times the global value it
would lift the cells that read the global state right after it by 0.75 dB. R lies near 1.5
times the noise, so noise alone never exceeds the bound. When the noise itself rises, the
grid residuals carry the rise into the global state, and R follows within a few CPs.

The global state does not start from a single residual, because the first residual after
the datapath reset can come from a pilot with an ingress tone on it, and a state that high
would fall by only a sixteenth per residual. When the global state is empty at the start of
a data symbol, the symbol's first two residuals are held and leave it empty. The third sets
it to the median of the three (the middle value), and the residuals after it update it. A
symbol with fewer than three residuals does not change the global state, and its
held residuals are dropped. Each residual of the start updates its group state when it
arrives. The 16 residuals right after the start update the global state by a quarter,
v' = v + ((min(e, 4·v) - v) >> 2), in any symbol, and the later ones by the table. The
state then settles within the first data symbol from whichever residuals it started.

A third state, the CP reference R, follows the CP residuals alone. Each CP residual e of a
symbol with exponent E sets R to v + ((min(e, 2·v) - v) >> 2), with v the aligned old value,
and stamps it with E. R is aligned by the rule above. When R is empty at the start of a data
symbol, the symbol's first two CP residuals are held and leave it empty, and the third sets
it to the median of the three. As for the global state, a symbol with fewer than three CP
residuals does not change R.

In a symbol estimated with P = Dx·Dy, a grid residual e at span s that exceeds 4·R_s is
replaced by e' = max(R_s, 8·R_s - e) before it updates the group and global states, where
R_s is R aligned to the symbol's exponent after the CP residuals of the symbol's cells
before s. The replacement falls from 4·R_s to R_s as e rises from 4·R_s to 7·R_s, so a
residual near the bound moves the states by about as much as it moves itself. A replaced
residual also limits the new value of its group state to e', that is
v' = min(v + ((e' - v) >> 2), e'), unless that state is marked. While R_s is empty the grid
residual is used as it is, and so are the grid residuals of symbols with P = Dx and the
residual of a grid pilot that stands out (section `Pilot outliers`_).

The limit is needed because at P = Dx·Dy with class 0 the channel fills most of the class
band, and the leave-one-out rows predict a grid pilot only to about 45 dB below the channel.
On a clean channel with an echo inside the guard the grid residuals would then report that
prediction error, 10 to 30 dB above the error of the cells. A CP residual compares a pilot
with the estimate that the cells use, so it reads the noise plus 49/9 times the estimate
error (for white noise about 1 + G times the noise, with G the sum of the squared taps of
the cell's filter row). R is therefore about 2 to 3 dB above the disturbance of the cells on
such a channel. With white noise R settles near 1.5 times the noise, and a grid residual
exceeds four times that with a probability of about 0.3%, so the states follow white noise
as before. At P = Dx the leave-one-out rows follow the channel, and the states stay as
before.

R averages over about four CP residuals and limits each to twice its value, so the few CPs
next to a border with a strong echo lift it by at most a quarter each, and it falls back
within a few CPs. It starts from the median of its first three CP residuals, so that neither
a CP next to such a border nor a CP with an ingress tone sets it alone. When two of the
first three CPs lie next to such a border, R starts high and the first data symbol limits
fewer grid residuals, and the limit of the next symbol brings those groups back. The
value within the symbol is used, and a replaced residual limits its group state, so that
the limit holds from the first data symbol after the datapath reset on. A group state built
from unlimited residuals would otherwise fall by only a quarter, about 1.25 dB, a symbol.
Note that next to a segment border where a strong echo spoils the virtual points, the
limited grid residuals no longer report that error in full, so those cells can carry
weights several dB above their own signal-to-noise ratio.

The limit does not apply to a pilot that stands out, because its leave-one-out residual is
the measurement of the disturbance that the filter carries into the group's cells. A tone
10 dB below a data cell on a scattered pilot of a clean signal gives a residual of about a
fifth of the tone power in each symbol where the pilot is on the grid, and the group state
falls by a quarter in each of the three symbols between. Only the group of the pilot
is raised. The cells of the neighbouring groups also carry the tone through the filter in
those symbols but keep their own limited residuals, and they take it from the spread term
below. A pilot whose tone
lies less than about 20 dB above the prediction error of the pilots before it (for example
the same tone at a signal-to-noise ratio of 35 dB) does not stand out and keeps the limit.

The mark of a group state tells that its last rise came from a measurement of the
disturbance of the cells. A residual e that is used as it is and lies above the aligned old
value (e > v) sets the mark when it is a CP residual or the residual of a grid pilot that
stands out, and clears it when it is any other grid residual. A replaced residual and a
residual at or below v leave the mark as it is. An empty state has no mark, and the scaling
by the fall of the global state (below) keeps it.

A marked state is not limited by a replaced residual, so it falls by a quarter per residual
like any other state. Without this exception the replaced residual of another grid pilot of
the group would cut the state to the clean level in one step. That pilot lies on the grid in
the symbols between those of the pilot with the tone, where the tone is still on a data cell
of the group. Its residual exceeds 4·R_s on a channel that fills the class band, and about
0.3% of the residuals exceed it with white noise. A CP residual measures the cells in the
same way, for example when a tone on a grid pilot that does not stand out reaches a CP next
to it through the filter. A state raised by grid residuals used as they are, as in the first
data symbol after the datapath reset, carries no mark, and the limit applies to it.

A cell of group g reads two values, both aligned to its symbol's exponent:

* A, its group state as it stood when the symbol started, before any of the symbol's
  residuals,
* B, the global state after the residuals of the symbol's cells s < 48·g.

A group state holds the level of earlier symbols, and when the error of a whole symbol
falls, for example at the end of a channel change, it would hold the old level for several
symbols. A is therefore scaled down by the fall of the global state within the symbol,
which is measured in sixteenths of an octave. The level of a value x >= 1 is

   lg(x) = 16·(n(x) - 1) + m(x)

where n(x) is the bit length of x and m(x) the four bits below its leading one, that is
(x >> (n(x) - 5)) mod 16 for n(x) >= 5 and (x << (5 - n(x))) mod 16 otherwise, and
lg(0) = 0. Let G be the global state aligned at the symbol start, before any of the
symbol's residuals. When A, B and G are all not empty, the fall of group g is

   F = max(0, lg(G) - lg(max(B, 1)) - 16)

and the group reads A' = (A·T[F mod 16]) >> (15 + (F div 16)) in place of A, with the
factors T[r] = round(2^15·2^(-r/16)) given in the following table.

===== ======= ===== ======= ===== ======= ===== =======
r     T[r]    r     T[r]    r     T[r]    r     T[r]
===== ======= ===== ======= ===== ======= ===== =======
0     32768   4     27554   8     23170   12    19484
1     31379   5     26386   9     22188   13    18658
2     30048   6     25268   10    21247   14    17867
3     28774   7     24196   11    20347   15    17109
===== ======= ===== ======= ===== ======= ===== =======

When F > 0 the group state is also replaced by A', stamped with E, before the group's own
residuals are applied, whether or not the group has residuals in the symbol. A rise of the
error gives F = 0 and is followed by B. The margin of one octave keeps the wander of the
global state from scaling a group, and a group with a narrowband disturbance keeps its
excess over the global state. Because F follows the ratio G/B in sixteenths of an octave, a
small move of the global state moves the scaled groups by about as much, and no power of two
of G or B acts as a threshold.

The cell's value is max(A, B), taking only the ones that are not empty, or 0 when both are
empty. A measured value is raised to at least 1.

A pilot that stands out (section `Pilot outliers`_) is not replaced, so in a symbol in
which it lies on the grid the filter spreads its disturbance into the estimates of the
cells around it, also in the neighbouring groups. Those cells carry a spread term. Every
entry that stands out carries the level lambda = lg(E_j) of its prediction error energy.
For a live cell off the grid (d != 0) of a data symbol estimated with P = Dx·Dy, let a be
the largest abs(h_t) and lambda the largest level over the taps t of its filter that hold
such an entry, where h_t are the coefficients as applied (row f, or row 96 - f with the
taps in reverse order). Its measured value v is then raised to min(2^32 - 1, v + X) with

   X = (a^2·(16 + (lambda mod 16))·2^(lambda div 16)) >> 32

A cell none of whose taps holds such an entry has X = 0, and a cell without a measurement
stays at 0. The disturbance delta of a pilot that stands out is at least 18 dB above the
prediction error of the entries before it, so E_j reads abs(delta)^2 and X the error
abs(h_t·delta)^2 of the cell's estimate. The states do not take X, because the pilot lies
off the grid in the other symbols of the frequency-only mode, where the same cells carry no
spread error.

For the same reason a residual of such a symbol whose window holds such an entry is left
out of the states and R, as one past a span end is. This applies to a CP residual when any
of the 16 taps of its cell holds an entry that stands out, and to a grid residual when any
tap other than its own pilot (tap_7) does. The pilot that stands out keeps its own
residual. Without this rule the CP and leave-one-out residuals next to the pilot would
carry the spread error into their groups, whose cells would then read it in every symbol.
Neither rule applies at P = Dx, because there the outlier rule's prediction of a clean
entry lies only about 13 dB below the entries, so the E_j of a pilot that stands out can be
the error of the prediction rather than of the pilot.

The value leaves as ``nvar`` = v >> e_v and ``nvar_exp`` = e_v, where e_v = max(0, b - 15)
and b is the bit position of the leading one. ``nvar`` = 0 therefore means that no
measurement exists, and the equalizer gives such a cell weight 0.

The first data symbol after the datapath reset reads only the global state, which is built
from its own residuals as the symbol proceeds. Its cells carry measured weights from the
group after the one that holds the symbol's third residual. Without signal in the left
margin that group is span group 3 or 4. With signal in the left margin the grid residuals of
the first symbol start at span 7·P, so the cells up to the end of the group that holds the
third grid residual (span 9·P when no CP residual comes earlier) can carry ``nvar`` = 0. A
state
that has aged past an exponent step of more than 2 is treated the same way. Preamble symbols
neither read nor change the states or R, and ``desc.flush`` has no effect on them.

To keep the second rule exact, the first cell of a group leaves the look-ahead line only
when every residual of the earlier groups has been applied. With the second filter pass of
every grid pilot this lengthens the output of a data symbol by about 200 clocks at GI 1/64
in the unit tests.

Grid export
~~~~~~~~~~~

After the cells of a data symbol have passed, the estimator offers the symbol's pilot grid
to the CIR slot of the FFT engine on ``cir`` (modport ``est``). A grid is 1,024 values
n = 0 to 1023 in that order, the last one marked with ``grid_last``. Value n is the sequence
entry T of grid index n as the filter sees it (L rotated by p_c), ``grid_i`` = T_I and
``grid_q`` = T_Q, when grid point n is a live pilot of the symbol, and 0 otherwise. Virtual
points are not exported. Grid indices run from 0 to 75 at P = 48 and 0 to 38 at P = 96, so
the values from 76 or 39 on are 0. After the inverse transform of the CIR slot a path of
delay x samples lies at bin (P·(x - tau)/4) mod 1024, so a later echo lies at a higher bin
and the bin width is 4/P samples.

The values are held in a 76-entry buffer written as the grid pilots pass and streamed after
the symbol's last cell, one per clock while ``grid_ready`` is high. A data symbol that starts
while the previous grid is still being streamed is not exported. It is counted in
``est_status.grid_drops`` (8 bits, wrapping, cleared by the datapath reset), and the main
path never waits for the export. Preamble symbols are not exported, and neither are the
flushed data symbols of the two-dimensional mode (section `Timeline breaks and flush`_).
The flushed symbols of a restart or idle flush leave back to back, so a drop among them
would depend on clocks. They are not counted in ``grid_drops``, and the echo periods of the
measurement unit are made of the grids of the other data symbols only.

Two-dimensional grid
~~~~~~~~~~~~~~~~~~~~

In two-dimensional mode (``cfg.est_2d`` = 1) the core estimates the emitted data symbol,
three data symbols older than the arriving one, from the cells and pilot values that the
timeline gives it in span order (section `Two-dimensional mode`_). The timeline requests the
``emit`` class stream with the emitted symbol's descriptor as it was latched at release, and
each cell's ``cls`` and ``sign`` come from that stream. In frequency-only mode they come
from ``arrive`` as above.

A symbol that the timeline marks as estimated in two dimensions uses P = Dx. Every other
symbol uses P = Dx·4 and the frequency-only rules unchanged, with the cells and classes of
the emitted symbol. The segments, edge pilots, notches, anchors, phase steps, filter rows,
noise states and output fields follow the sections above with P = Dx, and the items of the
following table differ.

===================== ===================================================================
Item                  At P = Dx
===================== ===================================================================
Grid pilot value L    The time-interpolated value that the timeline gives with a live cell
                      on the Dx grid, used in place of sgn·rnd_17(56174·Y'). An edge pilot
                      off the Dx grid keeps its own least-squares value
Grid index            q(s) = (s + g0) div P, up to 300 at P = 12 and 150 at P = 24
Centre delay tau      4·(Ng/8)·(4 - c), so a flat channel lies at the same place in the
                      class band as on the Dx·4 grid, and the delay range of every class
                      starts just below zero
K of virtual points   2^22/P rounded, 349525 at P = 12 and 174763 at P = 24
Fine phase            f = d·96/P, that is 8·d at P = 12 and 4·d at P = 24
Look-ahead            At most 11·P cells next to a replaced entry, 132 at P = 12 and 264 at
                      P = 24, and 10·P elsewhere
Span-end prediction   Not used. It is defined for P = 48 only, so every side takes the
                      phase-slope continuation
Leave-one-out scale   K of the table below, by class, row and j
Continual pilot on    Entry replaced by V in every symbol and excluded from the anchors
the grid              and phase steps, and the cell handled as a continual pilot off the
                      grid, as given below
Grid export           The emitted symbol's own scattered pilots, as given below
===================== ===================================================================

Off-grid continual pilots take the CP residual with the scale 356807, as in frequency-only
mode. Their value is a single least-squares value of the emitted symbol, and they are
compared with an estimate from time-interpolated pilots, so they also see the error of the
time interpolation, for example when the channel changes between symbols.

A continual pilot on the Dx grid (a live cell of class ``CLS_CP`` with d = 0) is a grid
pilot whose time-interpolated value mixes the pilots of two symbols, so an ingress tone on
it cancels in some symbols and stands out in others. Where it stands out, the outlier rule
at P = Dx often misses it, because the prediction error of the clean entries before it is
large at P = Dx and a tone that half cancels exceeds it by less than the first bound. In the
model, a tone 10 dB above a data cell on continual pilot 96 at GI 1/128 was replaced in two
of the eight symbols from data symbol 4 on, and the filter carried it into eight groups. The
entry of every continual pilot on the grid is therefore replaced by V in every symbol,
without the tests of section `Pilot outliers`_, and the cell is handled as a continual pilot
off the grid:

* It gives the CP residual of section `Noise variance`_, with D = L - H, where L is the
  cell's own least-squares value sgn·rnd_17(56174·Y') and H its estimate (the entry V,
  since row 0 of the filter is its own entry). It gives no grid residual.
* Its estimate leaves as rnd_1(H + L), as in section `Interpolation`_.

A tone on such a pilot therefore enters neither the filter nor a grid residual, and, as in
frequency-only mode, its CP residual raises the noise state of its own group only. This holds
for the held pilot of section `Held pilot`_ as well, whose entry is replaced either way. Its
own least-squares value also carries the tuner DC until the front end has removed it, so its
CP residual raises the noise state of its group and its estimate carries half the DC
meanwhile. It is not excepted, because a tone on continual pilot 96 at the window centre
lies on the held pilot, and its group must still take the tone from the CP residual.

A continual pilot in a span margin has the class ``CLS_MARGIN``, but its value mixes two
symbols in the same way, and its entry reaches the filter of the window carriers within
eight grid intervals of it. A live margin cell on the grid whose carrier k has k mod 3408 in
table 21.63, and which is not an edge pilot, is therefore a continual pilot on the grid for
the outlier rule and for the anchors and phase steps (sections `Pilot outliers`_ and `Grid
sequence`_). It is handled as any other margin pilot otherwise, so it gives a grid residual
from its entry V and no CP residual. The class stream marks no continual pilot in a margin,
so the estimator takes k mod 3408 of span cell 0 from a remainder of k0 formed after the
datapath reset, in the same clocks as k0 mod 96, and counts it along the span.

A grid point at P = Dx lies on a pilot of the timeline's symbol n + j with
j = ((s + g0') mod (Dx·4)) div Dx, where g0' = (k0 - Dx·(l mod 4)) mod (Dx·4) is the grid
phase of the emitted symbol on its own pilots. Its value mixes two least-squares values with
the weights j/4 and (4 - j)/4, so its noise is w_j = ((4 - j)^2 + j^2)/16 = 1, 5/8, 1/2 or
5/8 times that of a single pilot. Tap t of the filter window has the weight w of
j_t = (j + t - 7) mod 4, and a leave-one-out residual takes

   K = round(2^16·(49/9)/(w_j + sum over t of lambda_t^2·w_(j_t)))

so that e stays unbiased for white noise. Virtual points are weighted like the pilot slot
they occupy. The scales are given in the following table, generated by
``scripts/gen_est_filters.py`` and held in ``cpd_est_pkg.sv``.

===== ==== ========= ========= ========= =========
Class Row  j = 0     j = 1     j = 2     j = 3
===== ==== ========= ========= ========= =========
0     Full 82023     82038     82042     82036
0     Near 98657     98855     98807     98707
1     Full 110203    110851    110974    110326
1     Near 108879    109422    109552    108977
2     Full 181869    205040    238635    207853
2     Near 179814    203558    233260    202626
3     Full 250222    319284    380001    316051
3     Near 248423    314784    376462    312803
===== ==== ========= ========= ========= =========

In two-dimensional mode the grid export carries the emitted symbol's own scattered pilots,
so the CIR slot and the measurement unit see the same grid and bin width as in
frequency-only mode. Value n is the sequence entry at span position n·Dx·4 - g0' when that
cell is live, and 0 otherwise. At these positions j = 0, so the value is the symbol's own
least-squares value rotated by p_c, or its V where the entry is replaced. Grid indices run
from 0 to 75 at GI 1/64 and 0 to 38 at GI 1/128, as before.

The core's unit tests feed ``cpd_est_core`` directly with cells, classes and pilot values
as the timeline gives them, each pilot value being the applied channel plus noise scaled by
the square root of w_j, and compare every output field with a bit-true model of this
section. The following table gives the figures printed by those runs. The last column
compares the mean reported variance with the mean of noise plus estimate error over the data
cells, which is what a weight has to follow.

=============================================== ============= ================ ==============
Case                                            All cells     Outer 300 each   Variance
=============================================== ============= ================ ==============
Flat channel, GI 1/64                           -62.4 dB      -62.4 dB
Flat channel, GI 1/128                          -62.6 dB      -62.6 dB
Two paths, class 2, three notches, GI 1/64      -43.1 dB      -54.5 dB
Echo at -10 dB, 28.8 samples, GI 1/128          -47.7 dB      -40.3 dB
Two paths, noise, GI 1/64                       -45.6 dB      -45.7 dB         -1.50 dB
Echo at -10 dB, 28.8 samples, noise, GI 1/128   -44.6 dB      -44.2 dB         -0.86 dB
=============================================== ============= ================ ==============

The same echo with class 1 reads +0.85 dB. The two-path case reads about 2 dB low in the
middle of the span in two-dimensional mode, and its mean lies at the 1.5 dB limit of the
test. Before the span-end rule the residuals past the span ends hid this, and the echo case
read 4.4 dB high.

Filter class
~~~~~~~~~~~~

In two-dimensional mode with ``cfg.fclass_force`` = 0 the class c of a data symbol is chosen
from the delay spread S that the measurement unit reports on ``meas_status.delay_spread``
(elementary samples, see the echo profile in the measurement datapath section). The class
is the largest c whose limit in the following table is at least S, and 0 when S exceeds
every limit. A limit is the upper end of the class's delay range, tau plus the band's
half-width of (2048/P)·band samples, less a quarter guard (Ng/4) for the main path's place
in the window and for echoes ahead of it, rounded down. In frequency-only mode the class
stays 0 unless forced, as before.

===== ===================== ============== ============== ============== ==============
Class Delay range, P = 12   Limit, P = 12  Limit, P = 24  Limit, P = 48  Limit, P = 96
===== ===================== ============== ============== ============== ==============
3     -4 to 68 samples      52             26             1              0
2     -4 to 132 samples     116            58             17             8
1     -4 to 196 samples     180            90             33             16
0     -4 to 260 samples     none           none           none           none
===== ===================== ============== ============== ============== ==============

The columns P = 48 and P = 96 apply to the symbols that the timeline estimates from their
own pilots. An unflushed data symbol, emitted on the arrival of a later one of its own
timeline (item 3 of section `Order of symbols`_), takes the S reported when its first cell
is accepted. A flushed data symbol takes the S of the last unflushed data symbol emitted
before it, and looks it up in the column of its own grid. S counts as 0 with c = 0 until the
first echo evaluation after the datapath reset, that is until ``meas_status.echo_updates``
first changes, and a flushed symbol also takes c = 0 when no unflushed symbol since the
datapath reset had a spread. The class therefore changes only at a symbol boundary. A
forced class (``cfg.fclass_force`` = 1) applies in both modes, as before.

The measurement unit updates S at the end of each echo evaluation. Let the last CIR block of
an echo period be the grid of the emitted data symbol m. The export, inverse transform and
bin stream of that grid end at least 9,000 clocks after the symbol's last cell, and with the
evaluation and a wait for the FFT engine the evaluation ends within 19,000 clocks. An
unflushed data symbol reaches the core at least 27,000 clocks after the last cell of the
data symbol emitted before it, because a symbol period is 33,024 clocks or more, a symbol
takes at most 6,000 clocks in the core, and the earlier symbol left on an earlier arrival or
by a flush before it. So the spread of that period applies from the next unflushed data
symbol that the core starts after m, and the flushed symbols that follow take it from
there. A model reproduces this in symbol terms, in the order in which the core starts the
symbols.

A restart changes none of this. The measurement unit keeps S and its count of evaluations,
the core keeps its kept spread and the echo period in progress continues with the grids of
the new run. The first data symbols of the new run therefore take the spread of the last
evaluation of the old run until an evaluation ends in the new run. The order that counts
is the order in which the core starts the symbols, not their sequence numbers, which
start from 0 again in the new run. This is intended, because the delay spread belongs to
the channel, and the timing and offset that a new acquisition finds move every path alike.
Only the datapath reset returns the class to 0.

The symbols of a restart or idle flush leave back to back, and a restart flush can follow
an unflushed symbol within a few hundred clocks. An evaluation can therefore end during a
flush at a clock that depends on the stalls of the output, which is why a flushed symbol
does not read S itself. The rule above holds while the core takes each unflushed symbol as
it arrives. When the output has been held so long that the core starts such a symbol less than
19,000 clocks after the last cell of the symbol before, the spread can apply one data symbol
later.

Preamble symbols
~~~~~~~~~~~~~~~~

Every cell of a preamble symbol leaves unchanged with the estimate 0, ``nvar`` = 0 and
``nvar_exp`` = 0. Its ``cls`` is ``CLS_MARGIN`` for s < 96 or s > 3503 and ``CLS_DATA``
otherwise.

Output fields
~~~~~~~~~~~~~

The fields on ``out`` are listed in the following table. Cells leave in span order, 3,600
per symbol.

================ ==========================================================================
Field            Content
================ ==========================================================================
``i``, ``q``     Y', the derotated cell (the drained cell for a preamble)
``h_i``, ``h_q`` Channel estimate, same scale as the cell, 0 outside segments, the mean of
                 section `Interpolation`_ at an off-grid continual pilot
``nvar``         Noise variance mantissa, 16 bits, 0 while no measurement exists
``nvar_exp``     Noise variance exponent, value ``nvar``·2^``nvar_exp`` cell units squared
``cls``          Class from the class stream, or the preamble rule above
``span``         Span index
``first``        Span index 0
``last``         Span index 3599
``desc``         Descriptor of the symbol's first cell
================ ==========================================================================

Two-dimensional mode
~~~~~~~~~~~~~~~~~~~~

With ``cfg.est_2d`` = 1 the estimator interpolates the scattered pilots in time before it
interpolates them in frequency. The symbol timeline ``cpd_est_hold`` is placed at the
estimator's input. It holds the last three data symbols, keeps a history of the least-squares
pilots on every grid carrier, and passes the estimator core one symbol at a time. Symbol n
is emitted while data symbol n + 3 arrives, so each emitted cell on a grid carrier comes with
a pilot value interpolated between the pilots of two symbols that bracket it. The core then
runs the segment, grid, filter and noise rules of the previous sections on the grid of Dx
carriers instead of Dx·Dy. With ``cfg.est_2d`` = 0 the timeline passes every symbol through
in arrival order with its arriving classes, and the estimator behaves exactly as described
in the previous sections.

``cfg.est_2d`` is a static field, so the mode holds from the end of the datapath reset to
the next datapath reset, and every symbol drained in between uses it.

Timeline interface
^^^^^^^^^^^^^^^^^^

The timeline hands the core its cells on ``cpd_est2d_if`` (modports ``hold`` and ``core``),
which is defined in ``rtl/common/cpd_est2d_if.sv``. The timeline requests both class
streams itself, so the core no longer requests one. The fields are listed in the following
table. Every field except ``ready`` is driven by the timeline, and an entry moves when
``valid`` and ``ready`` are both high.

================ ========================================================================
Field            Content
================ ========================================================================
``i``, ``q``     The drained cell Y as it arrived, 18 bits each, not derotated
``span``         Span index s, ascending from 0 to 3599 within a symbol
``first``        s = 0, ``desc`` valid
``last``         s = 3599
``desc``         Descriptor of the emitted symbol, as it was released
``cls``          Class of the emitted symbol's cell (``CLS_DATA`` for a preamble)
``sign``         ``sign`` of the emitted symbol's class entry (0 for a preamble)
``two_d``        1 when the symbol is estimated on the grid of Dx carriers with the pilot
                 values below, 0 when it is estimated in frequency only. Constant within a
                 symbol, 0 for a preamble
``flushed``      1 for a flushed symbol, that is a data symbol of a closed timeline,
                 constant over the symbol
``pilot_valid``  1 on every live grid carrier of a symbol with ``two_d`` = 1, else 0
``pilot_i``,     The time-interpolated least-squares pilot value V of the cell, 18 bits
``pilot_q``      each, valid with ``pilot_valid``
================ ========================================================================

A two-entry register stage (``cpd_est_skid``) is placed between the timeline and the core.
Its ready to the timeline is the inverted flag of its second entry, so the stall of the
front end's pipeline reaches neither the timeline nor the FFT drain and the class streams
behind it. A cell reaches the core one clock after the timeline presents it, and the stage
passes one cell per clock while the core is ready. The checker ``cpd_est_skid_chk`` asserts
that the stage loses no cell, keeps their order and holds its output while stalled.

A cell is live by the rule of section `Segments and pilots`_. A grid carrier is an absolute
carrier k with k mod Dx = 0. The core derotates every cell by its own symbol's ``desc.cpe``
and its offset w (section `Input derotation`_) as before. On a cell with ``pilot_valid``
set it uses V in place of the least-squares value L of its own cell, and V is in the same frame as L, so it needs no
further rotation before the grid sequence. Edge pilots, continual-pilot residuals and cells
off the grid are taken from the cell itself as before. The core uses P = Dx and
g0 = k0 mod Dx for a symbol with ``two_d`` = 1, and P = Dx·Dy with g0 of the previous
sections otherwise.

The timeline requests the arriving class stream (``arrive``) for every data symbol that
arrives, with the arriving descriptor, and the emitted class stream (``emit``) for every
data symbol it emits from the symbol buffer, with that symbol's own ``lidx`` mod 4,
``gi128`` and ``rc_enable`` as latched at its release. In frequency-only mode the emitted
stream is not used.

Pilot history
^^^^^^^^^^^^^

A grid carrier k belongs to comb b(k) = (k div Dx) mod 4. Data symbol l carries a scattered
pilot on every grid carrier with b(k) = l mod 4, which is the rule k mod (4·Dx) = Dx·(l mod 4)
of the pilot generator. Whenever a data symbol arrives in two-dimensional mode, the
least-squares value

   L = sgn·rnd_17(56174·Y')

of each of its live cells on its own comb enters the history, where Y' is the cell
derotated by the symbol's own p_in (section `Input derotation`_) and sgn = -1 when the
arriving class entry's ``sign`` is 1, +1 otherwise. This is exactly the L that the core
forms for a grid pilot in frequency-only mode. Every pilot in the history has therefore lost
its own symbol's common phase error and window-offset ramp, and pilots of different symbols
share one frame. The history keeps the last two values of each grid carrier, 300 carriers at
GI 1/64 and 150 at GI 1/128.

Timeline and interpolation
^^^^^^^^^^^^^^^^^^^^^^^^^^

A timeline is a run of data symbols that the timeline unit treats as consecutive. Its data
symbols are numbered by their position t = 0, 1, 2, ... in the order they arrive, and
preamble symbols are not counted, so the data symbols on both sides of a preamble are
neighbours. Within a timeline, ``lidx`` mod 4 grows by one from each data symbol to the
next, and every data symbol has the same ``gi128``.

For an emitted data symbol at position n and a live grid carrier k, let
j = (b(k) - ``lidx`` mod 4) mod 4. The carrier's pilots around symbol n are then in the
symbols at positions n + j (the later pilot A) and n + j - 4 (the earlier pilot E). A pilot
is received when its position is 0 or more and its symbol has arrived before or together
with the emitted symbol's release from the buffer.

Each symbol's cells are scaled by its own FFT block exponent, so a pilot L of a symbol with
``desc.exponent`` = E_p is first brought to the emitted symbol's exponent E_n. With
d = E_p - E_n, the aligned pilot is sat_18(L·2^d) for d >= 0 and rnd_(-d)(L) for d < 0, for
I and Q separately. A and E below are aligned pilots. The pilot value is

==================================== ==================================================
Pilots received                      V, for I and Q separately
==================================== ==================================================
A and E                              rnd_2(j·E + (4 - j)·A)
A only                               A
E only                               E
==================================== ==================================================

For j = 0 the value is the symbol's own pilot. rnd_2 divides by 4 and rounds half away from
zero, and V always fits in 18 bits.

Order of symbols
^^^^^^^^^^^^^^^^

The symbol buffer holds up to three data symbols. The timeline takes the arriving symbols
one at a time, in the order below, and each arriving symbol is handled completely before
the next one is taken.

1. If the arriving symbol breaks the timeline (next section), the timeline is closed. The
   held symbols stay in the buffer.
2. A preamble bypasses the buffer and is emitted as it arrives, with ``two_d`` = 0. It
   leaves ahead of the data symbols still held (up to three, from this or earlier
   frames).
3. A data symbol that finds three symbols held releases the oldest one, which is emitted
   while the arriving symbol is written in its place, cell by cell. When the released symbol
   belongs to the arriving symbol's timeline, it is emitted with ``two_d`` = 1 and the
   arriving symbol's pilots take part in its values. When it belongs to a closed timeline,
   it is emitted as a flushed symbol (next section) and the arriving symbol's pilots take
   no part.
4. A data symbol that finds fewer than three held is only stored.

The output moves whole symbols and never interleaves two of them. Data symbols always leave
in arrival order. A data symbol arriving at position t is therefore emitted while the third
data symbol after it arrives, whether or not the timeline breaks in between, or at the
latest at the next idle or restart flush. Every data symbol that arrives releases at most
one held symbol.

Timeline breaks and flush
^^^^^^^^^^^^^^^^^^^^^^^^^

An arriving symbol breaks the timeline when any of the following holds.

* Its ``desc.flush`` is set. The acquisition unit sets it for the first symbol after the
  reset or a restart, after a gap in ``seq`` (which includes a symbol lost to an FFT
  overrun), after a dropped symbol and when it corrects l.
* It is a data symbol, the timeline holds at least one data symbol, and its ``lidx`` mod 4
  differs from the previous data symbol's ``lidx`` + 1 mod 4. A frame whose length is not
  a multiple of 4 data symbols therefore breaks the timeline at the next frame.
* It is a data symbol, the timeline holds at least one data symbol, and its ``gi128``
  differs from the previous data symbol's.

A closed timeline takes no further pilots. Each of its held symbols is a flushed symbol
(``flushed`` = 1) and is emitted with the pilots of its own timeline received before the
break, when the third data symbol after it arrives or at an earlier idle or restart flush.
When the closed timeline holds four data symbols or more, its flushed symbols are emitted
with ``two_d`` = 1 and the values of the previous section, with the position of the last
data symbol of the closed timeline as the last one received. Where the later pilot of a
carrier has not arrived, the earlier one is then always received and is used alone. When
the closed timeline holds fewer than four data symbols, some combs have no pilot yet, so
each of its symbols is emitted with ``two_d`` = 0 and the core estimates it from its own
pilots with the frequency-only filters. After a break the arriving data symbol starts a new
timeline at position 0, and the symbols of the new timeline never use a pilot of a closed
one. A preamble that breaks the timeline closes it in the same way, and the next data
symbol starts a new timeline.

The history therefore holds two banks of the last two values of each grid carrier. The
arriving symbols write the current bank. A break that closes a timeline of four data
symbols or more makes the other bank current and keeps the closed timeline's bank until its
last flushed symbol has left, which is at most three data arrivals later. A timeline that
reaches four data symbols needs four arrivals, so a bank is never wanted by two timelines at
once. A break of a shorter timeline keeps the current bank, because its flushed symbols read
no pilot.

A flush emits every held symbol at once, oldest first, each with the values of its own
timeline, and closes the current timeline first. Only a restart and the idle time start a
flush, because no data symbol arrives to release the held ones.

A restart (``cfg_bus.restart``) flushes the held symbols as soon as the last symbol released
before it has arrived completely. The sequencer gives that symbol's ``seq`` on
``cfg_bus.released_seq`` with ``released_any`` set, both sampled with the restart pulse, and
the flush is applied at once when the symbol has already arrived. Without ``released_any``
the restart changes nothing. Every symbol of the new run carries a later position in the
order of arrival, and its first symbol carries ``desc.flush``, which would close the same
timeline with the same pilots. The restart flush therefore changes only when the held
symbols leave, so they leave before reacquisition instead of after it. That first symbol
then finds the timeline empty.

The held symbols are also flushed when no cell has arrived at the estimator for 2^17 clocks
(1.79 ms or 32,768 input sample periods) while symbols are held. This is 3.94 symbol periods
in the 8 MHz mode and 2.95 in the 6 MHz mode. The flush lets the last symbols of a burst
leave and, after a loss of lock, lets the held symbols leave before reacquisition. The estimator's input idles that
long only when symbols are missing, after a restart or when the input stops, and the next
symbol after missing symbols carries ``desc.flush``. That symbol would close the same
timeline with the same pilots, and it finds the timeline empty instead. The idle flush
therefore changes when the held symbols leave and whether a later preamble leaves ahead of
them, but not their content, the order of the data symbols or the count of flush events. A
model places it ahead of the first symbol that arrives after an input pause of 2^17 clocks
or more and at the end of the input.

The datapath reset, including ``CTRL.ENABLE`` = 0, discards the held symbols together with
every other symbol in flight, and they are neither emitted nor counted.

Status
^^^^^^

The timeline reports through the estimator's status and events as listed in the following
table. The counts are cleared by the datapath reset.

========================== ================================================================
Field                      Content
========================== ================================================================
``est_events[EV_FLUSH]``   One clock for each timeline closed while it holds at least one
                           held symbol, whether a break, a restart or the idle time closes
                           it. In frequency-only mode, one clock for each arriving symbol
                           with ``desc.flush`` set
``est_status.flushed``     Flushed data symbols emitted, 8 bits, wrapping
``est_status.two_d``       ``two_d`` of the last data symbol emitted to the core
========================== ================================================================

Symbol buffer and throughput
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The buffer holds 3 slots of 1,800 words, each word two cells of 36 bits, in single-port RAMs
behind ``cpd_ram_sp`` (a 64-bit and an 8-bit part). An arriving data symbol writes word w of
its slot in the clock after the emitted symbol's word w has been read, so the timeline takes
one arriving and emits one held cell per clock. The history holds two banks of 300 words of
two pilots with their exponents (a 64-bit and an 18-bit part). Each grid carrier is read
twice, once in the emitted symbol's bank for its values and once in the current bank for the
arriving symbol's write. A restart or idle flush emits one cell per clock. A preamble and
every symbol in frequency-only mode pass the timeline without a clock of delay, once the
previous symbol has left it.

An emitted cell reaches the core 13 clocks after the arriving cell at the same span index
when the core is ready, and a 16-entry FIFO absorbs the core's stalls. An arriving symbol is
taken only as fast as the symbol it releases can leave, so its FFT result buffer is held
until about 3,600 cells have gone out. Because a break releases no more than an arrival in
the same timeline, every symbol period asks the output for at most one symbol, a data
symbol or a preamble, at every kind of break. At 20% ready the output carries about 6,650
cells a symbol period (8,870 in the 6 MHz mode), well over the 3,408 cells of a symbol, so
the backlog of a break is the same as that of any other symbol. With ``m_axis_tready`` low
for one symbol period, the released symbol waits in the formatter's elastic buffer (4,096
cells) and the arriving one in its FFT result buffer, which is the buffering that the
interface specifies.

A restart or idle flush emits up to three symbols back to back, 10,800 cells plus the core's
gaps between symbols. It starts only when no symbol is arriving, after a restart or an input
pause of 2^17 clocks, and at 20% ready it ends within about 1.7 symbol periods. After a
restart the reacquisition takes longer than that before the next symbol is drained.

Timeline verification
^^^^^^^^^^^^^^^^^^^^^

The unit testbench ``tb_cpd_est_hold`` drives the timeline alone with random cells, random
``desc.cpe``, ``desc.woff`` (-20 to +20) and block exponents (10 to 14 unless stated), a
notch and random stalls on the cells, both class streams and the output. A Python model written from this
section computes every emitted cell from the accepted inputs, and every field is compared,
the pilot value wherever ``pilot_valid`` is set. The model also counts the cells emitted
between the last cells of two consecutive arriving symbols without a pause between them,
and fails a test where that count exceeds 3,664 (one symbol plus the pipeline and FIFO).
The idle limit is shortened to 2^10 clocks in the testbench. The cases are listed in the
following table.

================== ==========================================================================
Test               Sequence
================== ==========================================================================
est_hold_steady    GI 1/64, 12 data symbols, a preamble, 8 data symbols and a preamble,
                   ending in an idle flush
est_hold_gi128     The same at GI 1/128 with valid 60%, classes 70% and ready 50%
est_hold_flush     Breaks by ``desc.flush`` with a full and a short timeline, an l mod 4
                   jump, a frame that breaks at the next preamble, a guard change and a
                   preamble with ``desc.flush``, exponents 0 to 31
est_hold_break     Frames of 5 to 7 data symbols, breaks by ``desc.flush`` one, two and
                   three data symbols apart, ready 20%
est_hold_idle      Idle flushes ahead of a symbol with ``desc.flush``, in a pause without a
                   lost symbol and at the end, exponents 2 to 28
est_hold_restart   Two restarts during the last symbol released before them, each flush
                   checked to start within 200 clocks of that symbol's end
est_hold_pass      Frequency-only mode, every symbol passed through in order
================== ==========================================================================

The checker ``cpd_est_hold_chk`` is bound in these tests and in every top-level test. It
asserts that nothing is active in reset, that the joined class entries match their cells,
that an arriving symbol is written only into a free slot or the slot being emitted, that a
buffer word of the emitted slot is read before it is written, that the output handshake
holds its cell while stalled, that symbols leave whole with consecutive spans, that data
symbols leave once each and in arrival order, and that at most one held data symbol starts
on the output while a data symbol arrives. Timing closure of the timeline has not been
run.

Measured accuracy
~~~~~~~~~~~~~~~~~

The unit tests compare every output field with a bit-true model of this section and
measure the interpolation error against the channel the testbench applied, over the data
cells of the window. Unless stated otherwise the signal continues 500 carriers past both
window edges and class 0 is used. The figures below are from those runs.

================================================ ========== ====================
Case                                             All cells  Outer 300 each side
================================================ ========== ====================
Flat channel, GI 1/64                            -62.7 dB   -63.0 dB
Flat channel, GI 1/128                           -62.6 dB   -62.6 dB
Flat channel, class 2                            -78.3 dB   -78.3 dB
Delay of 3 samples, GI 1/64                      -63.9 dB   -60.3 dB
Delay of 3 samples, GI 1/128                     -80.6 dB   -80.3 dB
Delay of 3 samples, borders in both margins      -65.4 dB   -65.4 dB
Echo at -6 dB, 50 samples, GI 1/64               -62.4 dB   -59.4 dB
Echo at -6 dB, 25 samples, GI 1/128              -27.7 dB   -20.4 dB
Echo at -10 dB, 57.6 samples, GI 1/64            -62.3 dB   -60.3 dB
Echo at -10 dB, 28.8 samples, GI 1/128           -33.4 dB   -25.9 dB
Echo at -10 dB, 57.6 samples, GI 1/64, noise     -43.0 dB   -42.1 dB
================================================ ========== ====================

In the last case Gaussian noise of 200 cell units per component (about 35 dB below the data
cells) is added, and the figures include it. Away from segment ends the error stays below
-60 dB in every clean case. At notch borders, at signal edges and at every segment end at
GI 1/128 the virtual points continue a single path, so a channel with a strong echo loses
accuracy within about eight grid intervals of those borders. The -10 dB echo at 90% of the
guard meets its target of about -40 dB over the outer 300 carriers at GI 1/64 through the
span margins and the span-end prediction. At GI 1/128 it reaches -25.9 dB, because the
look-ahead line cannot hold the 14 pilots of a prediction at P = 96.

In two further tests a tone 10 dB above a data cell is added on continual pilot 96 (window
carrier 1383), which lies on the grid in symbols 0 and 4, with noise 41 dB below the data
cells. The outlier rule replaces that pilot in both symbols, at GI 1/64 with random
``valid``, class and ``ready`` and at GI 1/128 with the line at its longest wait of 10·P
cells. These tests compare every output word with the receiver's bit-true model
(``dv/model``), which carries the outlier rule. The checker ``cpd_est_outlier_chk`` asserts that the output queue never holds more
than three entries, that no waiting entry is overwritten or leaves before its replacement,
and that the queue is empty at every symbol start.

The test ``est_outlier_sp_tone`` places a tone 10 dB below a data cell on window carrier 1431,
a scattered pilot in symbols 0, 4 and 8 that is not a continual pilot, on a flat channel with
noise of 10 cell units per component. The pilot stands out and is not replaced. For every
data symbol from the third on, the test takes the gap between the reported variance of the
tone's group and the mean disturbance of its data cells (estimate error, noise and the tone
on its own data cell), and fails when a gap exceeds 10 dB. The largest gap is +4.13 dB, and
the symbols where the pilot is on the grid read +2.16 and +2.08 dB.

The unit tests also compare every exported grid value with the model, with ``grid_ready``
high on 30% of the clocks in one case. With Gaussian noise on every cell (two-path channel,
200 cell units per component at the base exponent) the mean reported variance against the
applied one is given in the following table, both scaled to a common exponent.

================================================= ===========
Case                                              Error
================================================= ===========
Constant exponent, eight data symbols             +0.83 dB
Exponent alternating by 1 between symbols         +0.83 dB
Exponent step of 3 after five symbols             +0.78 dB
Common phase changing by 9000/2^16 turn a symbol  +0.88 dB
================================================= ===========

When the noise falls by 18 dB after five symbols, the mean reported variance of the
symbols from the fall on lies 13.6, 11.9, 10.6, 9.3 and 7.9 dB above the applied noise. The
groups read before the global average has fallen within the symbol of the fall are scaled
little, and with one grid residual per group and symbol their states then fall slowly. The
same fall in two-dimensional mode, with four grid residuals per group, reads 8.2, 4.2, 1.4,
0.6 and -0.2 dB.

No data symbol of these cases is without a measurement, because the testbench signal
continues into the left margin. The span-end residuals that the span-end prediction
continued smoothly read low, so leaving them out raised these figures from about +0.5 dB.

A weight has to follow the disturbance of its cells, noise plus estimate error, also on a
clean channel with an echo inside the guard. The unit tests ``est_noise_inside*`` and
``est_core_noise_inside`` apply an echo at -6 dB with noise of 40 cell units per component,
about 49 dB below the data cells. For every group of each data symbol from the third on they
take the gap between the reported variance and the mean disturbance of the group's data
cells, and they fail when the median gap of a symbol exceeds 10 dB, the tolerance between
median weight and MER. The largest median gaps are given in the following table.

================================================== =========== ====================
Case                                               Largest gap Without the CP limit
================================================== =========== ====================
Echo at 19 samples, GI 1/64                        +2.97 dB    +11.76 dB
Echo at 55 samples, GI 1/64                        +1.33 dB    +1.64 dB
Echo at 12 samples, GI 1/128                       +9.16 dB    +12.12 dB
Echo at 19 samples, two-dimensional core, GI 1/64  +1.33 dB    +1.33 dB
Echo at 19 samples, signal inside the window       +5.19 dB    +18.29 dB
================================================== =========== ====================

In the last case the noise is 20 cell units per component and the signal ends at edge
pilots inside the window. Note that where a strong echo spoils the estimate next to such a
border, the MER of the whole symbol is set by those few groups, and a median weight that
follows the typical group then lies far above it.

The top-level cases were run through the design and compared bit for bit with a model of
this section (five symbols each). The following table gives the first data symbol's median weight and its
cells with ``nvar`` = 0, and the largest gap between a symbol's median weight and its MER
from the third data symbol on.

========================== ============ ========================= ==========================
Case                       First symbol Cells with ``nvar`` = 0   Largest gap, symbols 3 to 5
========================== ============ ========================= ==========================
Clean, GI 1/64             55.3 dB      45                        -1.3 dB
Clean, GI 1/128            57.3 dB      45                        -1.1 dB
Clean, 6 MHz               55.5 dB      45                        -0.9 dB
Half-carrier offset        55.3 dB      45                        -1.8 dB
Signal 700 carriers wider  52.3 dB      234                       +0.6 dB
35 dB SNR, -10 dB echo     32.0 dB      0                         +0.4 dB
-20 dB echo past the guard 16.0 dB      46                        -4.5 dB
Ingress tone on CP 96      54.0 dB      46                        -1.7 dB
========================== ============ ========================= ==========================

In the ingress case the tone falls on a grid pilot in the third data symbol, and the pilot
outlier rule replaces that pilot by the interpolation from both sides, where the filter alone
would spread the tone over 16 grid intervals and bring the symbol to 21.5 dB.

The estimator has not yet closed timing in synthesis (Coping-Demod synthesis, sections 5 and 6).
