FFT engine datapath
-------------------

The FFT engine computes the forward 4096-point DFT of each framed symbol in six radix-4
decimation-in-frequency stages, one butterfly per clock. Data is held as 18-bit two's
complement I and Q with one block exponent per symbol. Each stage divides its outputs by a
power of two chosen from the peak of the whole stage input, so no stage can overflow and no
value is ever saturated. Every step below is exact integer arithmetic, and a model that
follows it literally reproduces the exponent, the probe responses and the drained cells bit
for bit.

The butterfly sums and the twiddle products are kept exact, and each stage output is rounded
once, half to even. This departs from the chapter's default "round", which is half up. Half up
would gather a constant offset into the low bins, where it would lower their SQNR by several
dB.

Notation: floor(x) is the largest integer not above x, and x >> s is the arithmetic right
shift floor(x / 2^s), so (-5) >> 2 is -2. Digit d of a position n is its base-4 digit
dig_d(n) = floor(n / 4^d) mod 4, with digit 0 the least significant. Re and Im are the I and
Q parts of a word.

Ports
~~~~~

The ports of ``cpd_fft`` are listed in the following table.

=============== ========================= ======================================================
Port            Modport                   Use
=============== ========================= ======================================================
``clk``         input                     Clock
``rst_n``       input                     Datapath reset, synchronous, active low
``cfg_bus``     ``cpd_cfg_if.fft``        ``fft_status`` and ``fft_events`` out
``fftw``        ``cpd_fftw_if.fft``       Framed useful-part samples with their index
``probe``       ``cpd_probe_if.fft``      Bin reads of a held result
``release_bus`` ``cpd_release_if.fft``    Transform-done notice out, release or drop in
``cells``       ``cpd_cell_if.src``       Drained cells in span order
``cir``         ``cpd_cir_if.fft``        Pilot grid in, channel impulse response out
=============== ========================= ======================================================

Input word
~~~~~~~~~~

Input sample n (n = 0 to 4095, the ``index`` of the write port) is placed into the 18-bit
word by a left shift of two bits:

.. math::

   x_0[n] = 4\,(i_n + j\,q_n)

where i_n and q_n are the signed 16-bit samples.

Stage sequence
~~~~~~~~~~~~~~

Stages t = 0 to 5 run in order. Stage t reads the 4096 words x_t and writes x_{t+1} in the
following steps.

1. The peak P_t is taken as the largest of abs(Re x_t[n]) and abs(Im x_t[n]) over all 4096
   positions. The magnitude of -2^17 counts as 2^17.
2. The right shift s_t is chosen from P_t. In stage 0 the left shift L is also chosen.
3. In stage 0 every word is multiplied by 2^L, giving the words b[n]. In stages 1 to 5,
   b[n] = x_t[n].
4. The butterflies combine the words in groups of four into the exact outputs y.
5. Every output is multiplied by its twiddle when its twiddle exponent is not 0, divided by
   2^(s_t) and rounded once. The results z are written as x_{t+1}.

The peak P_{t+1} of the next stage is therefore taken over the rounded outputs. Nothing is
scaled after stage 5, and its output x_6 holds the result mantissas.

Stage scaling
~~~~~~~~~~~~~

The right shift is the smallest s_t in 0 to 3 with P_t <= T_t · 2^(s_t), or 3 when there is
none. The limit T_t is 23,170 in stages 0 to 4 and 32,767 in stage 5, which gives the ranges
in the following table.

===== ============================ ============================
s_t   Stages 0 to 4                Stage 5
===== ============================ ============================
0     P_t <= 23,170                P_t <= 32,767
1     23,170 < P_t <= 46,340       32,767 < P_t <= 65,534
2     46,340 < P_t <= 92,680       65,534 < P_t <= 131,068
3     P_t > 92,680                 P_t > 131,068
===== ============================ ============================

The left shift L brings a small input up to the working range. It is chosen in stage 0 only,
as the largest value in 0 to 7 with P_0 · 2^L <= 23,170. A zero input gets L = 7, and L is 0
whenever s_0 is not 0. Stages 1 to 5 use no left shift.

Rounding
~~~~~~~~

R_k(a) divides the integer a by 2^k and rounds half to even. With v = floor(a / 2^k) and the
remainder f = a - v · 2^k (0 <= f < 2^k), R_k(a) is v + 1 when f > 2^(k-1), or when
f = 2^(k-1) and v is odd. Otherwise R_k(a) is v. R_0(a) is a. In shift form this is
(a + 2^(k-1) - 1 + c) >> k, with c the bit k of a in two's complement, which is the lowest
bit of v.

The following table gives R_2 for the ties and two other values.

============= ===== ===== ===== ===== ===== ===== ===== =====
a             -10   -6    -2    2     6     10    -5    5
R_2(a)        -2    -2    0     0     2     2     -1    1
============= ===== ===== ===== ===== ===== ===== ===== =====

Butterfly
~~~~~~~~~

Stage t combines the four positions that differ only in digit 5 - t. With G = 4^(5-t), every
position n with dig_{5-t}(n) = 0 heads one butterfly of the words b_p = b[n + pG], p = 0 to
3, and k = n mod G is the index of the butterfly within its group. Output y_q is written to
position n + qG. The outputs are

.. math::

   \mathrm{Re}\,y_0 &= \mathrm{Re}\,b_0 + \mathrm{Re}\,b_1 + \mathrm{Re}\,b_2 + \mathrm{Re}\,b_3 \\
   \mathrm{Im}\,y_0 &= \mathrm{Im}\,b_0 + \mathrm{Im}\,b_1 + \mathrm{Im}\,b_2 + \mathrm{Im}\,b_3 \\
   \mathrm{Re}\,y_1 &= \mathrm{Re}\,b_0 + \mathrm{Im}\,b_1 - \mathrm{Re}\,b_2 - \mathrm{Im}\,b_3 \\
   \mathrm{Im}\,y_1 &= \mathrm{Im}\,b_0 - \mathrm{Re}\,b_1 - \mathrm{Im}\,b_2 + \mathrm{Re}\,b_3 \\
   \mathrm{Re}\,y_2 &= \mathrm{Re}\,b_0 - \mathrm{Re}\,b_1 + \mathrm{Re}\,b_2 - \mathrm{Re}\,b_3 \\
   \mathrm{Im}\,y_2 &= \mathrm{Im}\,b_0 - \mathrm{Im}\,b_1 + \mathrm{Im}\,b_2 - \mathrm{Im}\,b_3 \\
   \mathrm{Re}\,y_3 &= \mathrm{Re}\,b_0 - \mathrm{Im}\,b_1 - \mathrm{Re}\,b_2 + \mathrm{Im}\,b_3 \\
   \mathrm{Im}\,y_3 &= \mathrm{Im}\,b_0 + \mathrm{Re}\,b_1 - \mathrm{Im}\,b_2 - \mathrm{Re}\,b_3

which is y_1 = b_0 - j b_1 - b_2 + j b_3 and y_3 = b_0 + j b_1 - b_2 - j b_3. The sums are
exact and fit 20-bit two's complement.

Output rounding
~~~~~~~~~~~~~~~

Output q of butterfly k in stage t has the twiddle exponent e = (q · k · 4^t) mod 4096.
Because k · 4^t < 1024, e is 0 exactly when q = 0 or k = 0. Those outputs are only scaled:

.. math::

   \mathrm{Re}\,z_q = R_{s_t}(\mathrm{Re}\,y_q), \qquad
   \mathrm{Im}\,z_q = R_{s_t}(\mathrm{Im}\,y_q)

Stage 5 has G = 1 and k = 0, so none of its outputs is multiplied. Every other exponent is
multiplied, including e = 1024 (q = 2 with k · 4^t = 512), whose twiddle is not exactly -j.
With W^e = w_r + j w_i,

.. math::

   \mathrm{Re}\,z_q &= R_{17 + s_t}\left( \mathrm{Re}\,y_q\, w_r - \mathrm{Im}\,y_q\, w_i \right) \\
   \mathrm{Im}\,z_q &= R_{17 + s_t}\left( \mathrm{Re}\,y_q\, w_i + \mathrm{Im}\,y_q\, w_r \right)

The four products and both sums are exact, and nothing is rounded or truncated before R.
Note that R_{17+s}(y · 2^17) equals R_s(y), so a scaled output is the same as one multiplied
by an exact 1.0.

The limits T_t keep every part of z within 131,069 in magnitude, so the 18-bit word never
overflows. In stages 0 to 4 every part of b is at most 23,170 · 2^(s_t), so the sum inside R
is at most 4 · 23,170 · 185,364 · 2^(s_t) in magnitude, where 185,364 is the largest
abs(w_r) + abs(w_i) of the table. This is below (2^34 - 2^16) · 2^(s_t), and the outputs that
are only scaled stay within 92,680. In stage 5 every part of y is at most
4 · 32,767 · 2^(s_5), which rounds to at most 131,068.

Twiddle factors
~~~~~~~~~~~~~~~

Twiddles are 18-bit signed with 1.0 at 2^17:

.. math::

   w_r(e) = R\left(2^{17} \cos\frac{2\pi e}{4096}\right), \qquad
   w_i(e) = -R\left(2^{17} \sin\frac{2\pi e}{4096}\right)

R rounds half away from zero and then limits the magnitude to 2^17 - 1. The limit only
changes exponents within one of 0, 1024, 2048 and 3072. No value of 2^17 cos or 2^17 sin
lies within 10^-4 of a rounding tie, so cosine and sine in double precision give the exact
table. Some entries are given in the following table.

========== ============ ============
e          w_r          w_i
========== ============ ============
1          131,071      -201
3          131,071      -603
256        121,095      -50,159
512        92,682       -92,682
1024       0            -131,071
1536       -92,682      -92,682
========== ============ ============

The engine rebuilds every W^e from a first-octant table (e = 0 to 512) by symmetry. The table
is generated by ``scripts/gen_twiddle.py``, which checks that the rebuilt values equal the
formula for all 4096 exponents and that the largest abs(w_r) + abs(w_i) keeps the stage limit
of 23,170 free of overflow.

Result and exponent
~~~~~~~~~~~~~~~~~~~

After stage 5, position r holds bin m = rho(r), where rho reverses the order of the six
base-4 digits, dig_d(rho(r)) = dig_{5-d}(r). Because rho is its own inverse, the mantissas of
bin m are I_m = Re x_6[rho(m)] and Q_m = Im x_6[rho(m)]. The block exponent is

.. math::

   E = 7 - L + \sum_{t=0}^{5} s_t

and lies between 0 and 25. With the 16-bit input samples,

.. math::

   \sum_{n=0}^{4095} (i_n + j\,q_n)\, e^{-j 2\pi m n / 4096} \approx (I_m + j\,Q_m) \cdot 2^{E - 9}

within the rounding error of the stages, so the exponent offset E0 is 9. The exponent is
reported with the transform-done notice (``done_exponent``), in the FFT status record and in
the ``exponent`` field of the descriptor that travels with the drained cells. A probe
response carries I_m and Q_m of the requested bin, and the drained cell of span index s
carries those of bin (s - 1800) mod 4096, both unchanged.

Precision
~~~~~~~~~

The precision is given as the SQNR against a double-precision DFT, with the mantissas scaled
by 2^(E - 9). The unit testbenches measure the engine over the 3600 span cells, and the
bit-true model measures all 4096 bins. The following table gives the results.

================================================ ============ =========
Input                                            Measured by  SQNR
================================================ ============ =========
Mean of four uniform values in ±20,000           Testbench    82.3 dB
Gaussian, standard deviation 6,553               Testbench    79.5 dB
Gaussian, standard deviation 3                   Testbench    77.9 dB
Full-scale QPSK, parts of 32,767 or -32,768      Testbench    81.9 dB
Full-scale DC, parts of 32,767 or -32,768        Testbench    exact
Impulse of 23,170 - 23,170 j                     Testbench    86.3 dB
Complex tone of amplitude 29,490 between bins    Testbench    68.9 dB
Parts of ±23,170 turning by j each quarter       Testbench    75.3 dB
Gaussian, standard deviation 7,500               Model        79.7 dB
Gaussian, standard deviation 2,000               Model        81.6 dB
Gaussian, standard deviation 125                 Model        81.4 dB
Gaussian, standard deviation 5                   Model        81.6 dB
Real tone of amplitude 30,000 on bin 7           Model        97.5 dB
================================================ ============ =========

The complex tone between bins is the lowest case. Its energy gathers into a few positions
in the last stages, while the rounding adds noise at every position. Its three symbols (bins
357.3, -1201.7 and 1790.25) give 68.9 dB to 69.1 dB. The input whose parts turn by j each
quarter drives the stage 0 outputs to 131,069, the largest value the limits allow.

Timing and buffers
~~~~~~~~~~~~~~~~~~

Each stage issues 1024 butterflies on consecutive clocks and then waits nine clocks until its
last outputs are written, because the next stage reads the same single-port banks. The shift
of the next stage is taken from the peak when its first butterfly reaches the rounding, which
is later than the last peak update.

The read data of every bank is registered at the RAM output before any other logic, because
the macro's clock-to-output takes most of the clock period. A butterfly's four words
therefore arrive two clocks after its issue. Probe and drain reads address the banks in the
clock of the request, so the extra register does not lengthen the probe response or the
drain. The following table gives the figures seen at the ports.

============================================== ==================
Quantity                                       Value
============================================== ==================
Last input sample to transform-done pulse      6,201 clocks
Probe request to response                      3 clocks
Drain rate                                     one cell per clock
Samples per clock accepted                     at most one
============================================== ==================

The engine owns three buffers. A complete symbol is transformed between its own buffer and
the buffer of the previous result, while the third buffer takes the next symbol. The
previous result must therefore have been drained up to its last accepted cell, or dropped
at its release handshake, no later than the clock after the last sample of the new symbol.
Otherwise the new symbol is lost whole, no transform starts and the ``OVERRUN`` event pulses,
and the lost symbol's buffer takes the next symbol. The same rule loses a symbol that
completes while the transform of the one before is still running, which needs samples closer
than 1.5 clocks on average.

A sample whose index does not follow the previous one, or a start on an index other than 0,
abandons the symbol being filled without an event. Filling restarts at the next start. Probe
requests are served only while a result is held for its probe pass, from the clock after the
transform-done pulse up to and including the clock of the release handshake. Requests at
other times get no response, and requests during the drain are a protocol error.

Release and drop
~~~~~~~~~~~~~~~~

A held result leaves the engine through one handshake on ``release_bus``. ``ready`` is high
from the clock after the transform-done pulse until the handshake, which takes place in the
first clock in which ``valid`` and ``ready`` are both high. ``desc`` and
``drop`` must stay constant while ``valid`` waits. The value of ``drop`` in the handshake
clock decides the result's fate, as listed in the following table.

======== ============================================================ ========================
``drop`` Result                                                       Buffer free for a new
                                                                      transform
======== ============================================================ ========================
0        Drained in span order with ``desc`` and the exponent E       In the clock of the last
                                                                      cell's handshake
1        Freed without a read, and no cell leaves                     In the handshake clock
======== ============================================================ ========================

A dropped result counts as drained for the overrun rule above. A symbol is therefore
accepted when the drop handshake comes no later than the clock after its last sample, and it
is lost when the drop comes later. A symbol accepted in the clock of a drop has its
transform-done pulse the usual 6,201 clocks after its last sample.

The exponent of a dropped symbol has already been reported with its transform-done pulse,
and FFT_STAT.EXPONENT keeps it until the next transform ends. The descriptor given with a drop is
ignored. A drop raises no event and changes no counter. A grid whose first value arrives
while the result is held, up to and including the handshake clock of the drop, is skipped
and counted in CIR_SKIP. A probe request in the handshake clock of a drop is answered with
the dropped result, even when a new symbol takes that buffer in the same clock.

A result that waits for its release, with or without ``drop``, is discarded by the datapath
reset.

CIR slot
~~~~~~~~

Between the drain of one result and the transform of the next symbol the result and scratch
buffers are idle. The engine uses that time for a 1024-point inverse transform of a pilot grid
sent by the channel estimator, and it streams the channel impulse response (CIR) to the
measurement unit. The grid is loaded into the scratch buffer, transformed by the same butterfly
in five stages of 256 butterflies and read from the result buffer. The slot never delays a
symbol. A transform of the main path that needs the buffers takes them in the clock it would
have taken them without the slot, and a grid that finds the buffers busy is skipped.

The signals of ``cpd_cir_if`` are listed in the following table. The grid side is driven by
the estimator and the CIR side is read by the measurement unit.

================ ========= ===== =============================================================
Signal           Direction Width Use
================ ========= ===== =============================================================
``grid_valid``   to FFT    1     Grid value valid
``grid_ready``   from FFT  1     High from the second clock after the datapath reset
``grid_i``       to FFT    18    Real part of grid value n, signed
``grid_q``       to FFT    18    Imaginary part of grid value n, signed
``grid_last``    to FFT    1     Marks value 1023, the last of a grid
``cir_valid``    from FFT  1     CIR bin valid
``cir_ready``    to FFT    1     Bin taken when high with ``cir_valid``
``cir_i``        from FFT  18    Real mantissa of bin m, signed
``cir_q``        from FFT  18    Imaginary mantissa of bin m, signed
``cir_bin``      from FFT  10    Bin index m, 0 to 1023 in order
``cir_last``     from FFT  1     Marks bin 1023
``cir_exponent`` from FFT  5     Block exponent E of the stream, constant within it
``cir_abort``    from FFT  1     One-clock pulse, the stream in progress ends without bin 1023
================ ========= ===== =============================================================

A grid is the 1,024 values n = 0 to 1023 in that order, and a new grid starts with the value
after ``grid_last``. ``grid_ready`` does not depend on the slot, so a grid is always taken at the
rate it is offered, whether it is transformed or discarded. The CIR stream follows the usual
valid and ready rules. ``cir_valid`` stays high and the bin stays stable until taken, except
that a stream that is abandoned drops ``cir_valid`` in the clock where ``cir_abort`` is high.
A stream whose bin 1023 is taken in the clock where the symbol is accepted is complete.
Bins already taken from an abandoned stream belong to no complete CIR, and the consumer must
discard them.

CIR arithmetic
~~~~~~~~~~~~~~

The inverse transform is computed as a forward transform with the real and imaginary parts
exchanged at the input and at the output, which is exact. With g_n = grid_i[n] + j grid_q[n],
the input word is

.. math::

   \mathrm{Re}\,x_1[n] = \mathrm{grid\_q}[n], \qquad \mathrm{Im}\,x_1[n] = \mathrm{grid\_i}[n]

for n = 0 to 1023, without a shift. The grid values use the full 18-bit range.

The transform is stages t = 1 to 5 of the stage sequence above, applied to 1,024 positions whose
digit 5 is 0. Every rule of the main transform holds unchanged, with stage 1 in place of stage
0 as the first stage. The peak P_1 is taken over the 1,024 input words, the left shift L and
the shift s_1 are chosen from P_1 with the limit of 23,170, stages 1 to 4 use that limit and
stage 5 uses 32,767. Butterfly k of stage t combines the positions that differ in digit 5 - t,
and output q carries the twiddle exponent e = (q · k · 4^t) mod 4096, which takes every fourth
entry of the table. Because P_1 is at most 2^17, which is below 8 · 23,170, the overflow bounds
of the main transform hold for the CIR as well.

After stage 5, position r (0 to 1023) holds bin rho_5(r), where rho_5 reverses the order of the
five base-4 digits of r. The parts are exchanged back, so bin m leaves as
cir_i[m] = Im x_6[rho_5(m)] and cir_q[m] = Re x_6[rho_5(m)]. The exponent is

.. math::

   E = 7 - L + \sum_{t=1}^{5} s_t

and lies between 0 and 22. The stream stands for the inverse DFT without the factor 1/1024,

.. math::

   \sum_{n=0}^{1023} g_n\, e^{+j 2\pi m n / 1024} \approx (\mathrm{cir\_i}[m] + j\,\mathrm{cir\_q}[m]) \cdot 2^{E - 7}

within the rounding error of the stages, so the exponent offset of the CIR is 7.

The CIR precision is given as the SQNR of the scaled stream against NumPy's inverse FFT of the
same grid multiplied by 1,024. The following table gives the results of the unit testbench.

================================================ ============
Grid                                             SQNR
================================================ ============
Gaussian parts, standard deviation 30,000        80.6 dB
Gaussian parts, standard deviation 5             72.9 dB
Level 40,000 with an echo of 12,000 at 37.4 bins 74.2 dB
Parts of 131,071 or -131,072                     83.2 dB
Constant -131,072 + 131,071 j                    105.4 dB
================================================ ============

The small grid is the lowest case, because the left shift stops at 7 and leaves its words
near 640.

CIR timing and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot is free while the result state is idle, that is from the clock after the last cell
of a drain or after the handshake of a drop (or from the datapath reset) until a symbol is
accepted for its transform. A grid is taken when the slot is free and no earlier CIR is still
in progress at the clock of its first value, and when no symbol is accepted in that clock. A taken grid passes through three phases.

1. Load. Value n is written to position n of the scratch buffer one clock after it is taken,
   while the peak P_1 is gathered.
2. Transform. It starts in the clock after the value marked ``grid_last`` and runs 5 stages of
   256 butterflies, each followed by the same nine idle clocks as in the main transform.
3. Stream. Bins 0 to 1023 are read from the result buffer and offered in order, one per
   clock while ``cir_ready`` is high, through a four-entry output FIFO.

A symbol accepted for its transform abandons a taken grid in any of these phases. Its transform
starts in the same clock as it would without the slot, and the butterflies of the CIR still in
the pipeline are dropped before they write. The rest of an abandoned grid is discarded as it
arrives. A grid that is not taken is discarded whole. A grid whose ``grid_last`` comes before
value 1023 is abandoned at that value, and a grid without ``grid_last`` on value 1023 is
abandoned there and discarded up to its ``grid_last``. The main path accepts a symbol
without regard to the slot, so neither the overrun rule nor the timing of a release, drop or
drain depends on the slot.

Every grid that does not end in a complete stream counts once in the CIR_SKIP field of the FFT
status, a count that saturates at 255 and is cleared by the datapath reset. ``cir_abort`` pulses
only for a grid abandoned in its stream phase. The figures seen at the ports are given in the
following table.

=============================================== ==================
Quantity                                        Value
=============================================== ==================
Grid values accepted per clock                  one
Value marked ``grid_last`` to first bin offered 1,332 clocks
First bin to bin 1023, ``cir_ready`` high       1,023 clocks
Status field                                    FFT_STAT bits 23:16 (CIR_SKIP)
=============================================== ==================

A grid that is sent at one value per clock into a free slot, with ``cir_ready`` held high,
is complete 3,378 clocks after its first value, so it is delivered whenever no symbol is
accepted within that time.
