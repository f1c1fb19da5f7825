Time synchronizer datapath
--------------------------

The time synchronizer correlates every elementary sample with the sample 4096 earlier and
sums the products over the last 32 and the last 64 samples at once. For each guard length it
finds the strongest point of a timing metric in every window of one symbol length, normalizes
it, and decides from consecutive windows which guard the signal carries. The peak gives the
symbol timing and the angle of the correlation at the peak gives the fractional carrier
offset. A separate framer cuts the useful part of every symbol out of the sample stream for
the FFT, either at the manual timing or, in automatic mode, at the detected one.

Every step below is exact integer arithmetic. Values are two's complement unless stated,
``>>`` is an arithmetic shift (floor), and a model that follows the steps reproduces the
reported status bit for bit.

Ports
~~~~~

The ports of ``cpd_ts`` are listed in the following table.

================ ========================== ===============================================
Port             Modport                    Use
================ ========================== ===============================================
``clk``          input                      Clock
``rst_n``        input                      Datapath reset, synchronous, active low
``cfg_bus``      ``cpd_cfg_if.ts``          Configuration in, ``ts_status`` and ``ts_events`` out
``in``           ``cpd_sample_if.snk``      Elementary samples, 16-bit I and Q
``fftw``         ``cpd_fftw_if.framer``     Useful-part samples into the FFT
``loop``         ``cpd_loop_if.framer``     Slips and ``restart`` in, boundary reports,
                                            symbol ratios and peak offsets out
================ ========================== ===============================================

Elementary strobes must be at least 4 clocks apart. The delay line and the sum sequence
depend on it, and a bound assertion checks it.

Delay line
~~~~~~~~~~

Each elementary sample x(n) = i + jq, counted from n = 0 after the reset, is rounded to 8 bits
per part:

.. math::

   r(n) = \mathrm{sat}_{[-128,127]}\big((x(n) + 128) \gg 8\big)

applied to I and Q separately. The delay line is a 4096 × 16 single-port RAM. On the strobe of
sample n it reads r(n - 4096) at address n mod 4096, and on the next clock it writes r(n) to
the same address.

Correlation sums
~~~~~~~~~~~~~~~~

With a = r(n) and b = r(n - 4096), the product and energy terms of sample n are

.. math::

   c(n) = a\,b^{*} = (a_i b_i + a_q b_q) + j\,(a_q b_i - a_i b_q)

   e(n) = a_i^2 + a_q^2 + b_i^2 + b_q^2

for n >= 4096, and c(n) = e(n) = 0 before, while the delay line still holds no real sample.
The sums over the last Ng samples are

.. math::

   P_{N_g}(n) = \sum_{m=n-N_g+1}^{n} c(m), \qquad E_{N_g}(n) = \sum_{m=n-N_g+1}^{n} e(m)

for Ng = 64 and Ng = 32, kept as running sums with a 64-entry history of terms. The table
below gives the widths, which hold every value exactly.

=================== ======= ==========
Quantity            Width   Signedness
=================== ======= ==========
r(n) parts          8       signed
c(n) parts          17      signed
e(n)                17      unsigned
P parts             23      signed
E                   23      unsigned
=================== ======= ==========

Sums exist for n >= 4096 only. The sums of sample n pass on to the metric in the order
Ng = 64, then Ng = 32.

Magnitude and angle
~~~~~~~~~~~~~~~~~~~

A vectoring CORDIC of 16 iterations gives the magnitude and angle of P. With x = Re P and
y = Im P in 25 bits and an angle z in turns × 2^20 (modulo 2^20):

1. If x < 0, then x = -x, y = -y and z = 2^19. Otherwise z = 0.
2. For i = 0 to 15, if y >= 0 then x, y, z = x + (y >> i), y - (x >> i), z + A_i, and
   otherwise x, y, z = x - (y >> i), y + (x >> i), z - A_i. All three use the values from
   before the step.

The arctangent table A_i = round(atan(2^-i) / 2pi · 2^20) is the following.

===== ======== ===== ======== ===== ======== ===== ========
i     A_i      i     A_i      i     A_i      i     A_i
===== ======== ===== ======== ===== ======== ===== ========
0     131072   4     10417    8     652      12    41
1     77376    5     5213     9     326      13    20
2     40884    6     2607     10    163      14    10
3     20753    7     1304     11    81       15    5
===== ======== ===== ======== ===== ======== ===== ========

The gain-corrected magnitude and the rounded angle are

.. math::

   M = (x_{16} \cdot 39797) \gg 16, \qquad a = \big((z_{16} + 8) \;\mathrm{mod}\; 2^{20}\big) \gg 4

where 39797 is 2^16 divided by the CORDIC gain 1.6467602, and a is read as a signed 16-bit
phase in turns × 2^16.

Timing metric and window peak
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing metric of each guard length is the maximum-likelihood form for a high SNR:

.. math::

   \Lambda(n) = M(n) - (E(n) \gg 1)

For Ng = 64 the sample count is cut into windows of Ns = 4160 samples, and for Ng = 32 into
windows of Ns = 4128 samples, window k covering n = k·Ns to (k + 1)·Ns - 1. At the end of each
window from k = 1 on, the peak is the first n of the window with the largest Λ(n). Its
position is p = n mod Ns, and its M, E and a are kept with it.

Window 0 of either guard gives no result. Its sums start at n = 4096 and hold fewer than Ng
terms on every sample but its last, and a sum of a few terms has a ratio near 1 at any
timing.

The peak of a symbol falls on its last useful sample, because the sum then covers the whole
guard against its copy 4096 samples later.

Correlation ratio
~~~~~~~~~~~~~~~~~

The normalized peak R (Q0.16) is the peak's magnitude over the mean energy of the two
correlated segments:

.. math::

   R = \begin{cases}
       0 & E = 0 \\
       65535 & M \ge E \\
       \min\big(\lfloor 2M \cdot 2^{16} / E \rfloor,\ 65535\big) & \text{otherwise}
       \end{cases}

A serial divider per guard computes R in 17 clocks.

Guard decision
~~~~~~~~~~~~~~

The window results of both guards are handled one at a time in the order their windows end,
Ng = 64 first when both end on the same sample. For a result of guard g with ratio R and
position p, the following terms are formed, where "last" refers to the previous result of the
same guard unless stated, and all "last" values are 0 or false after the reset.

============= ===================================================================================
Term          Definition
============= ===================================================================================
above         R >= ``cfg.guard_threshold``
close         the distance from p to the last p, taken modulo Ns into -Ns/2 to Ns/2, is at most 4
qualify       above, close and the last result of g was above
allowed       ``cfg.guard_auto`` is set, or g is the guard of ``cfg.gi128``
outranked     ``cfg.guard_auto`` is set, the last result of the other guard qualified, and its R is
              larger than this R
paired        the last result of either guard before this one was of Ng = 64
shadowed      ``cfg.guard_auto`` is set, g is Ng = 32, and either this result is not paired or
              4·R64 >= 3·R, where R64 is the ratio of the last result of Ng = 64
acquire       no guard found yet, qualify, allowed, not outranked and not shadowed
track         a guard is found, g is that guard, and above
============= ===================================================================================

On acquire the guard is found for good (until the next reset), ``ts_events[EV_GUARD]``
pulses once and the timing average starts. On acquire or track the reported fractional offset
and ratio are updated. Until a guard is found the reported ratio follows every window result
of either guard.

A signal with Ng = 32 gives Ng = 64 ratios near 0.5, well below 3/4 of R. A signal with
Ng = 64 also gives Ng = 32 ratios near 1. Its Ng = 32 metric is flat over the 33 positions
where the shorter sum lies inside the guard, and this plateau moves by 32 samples from one
4128-sample window to the next. The peak may therefore fall at the late end of the plateau in
one window and at the early end in the next, which makes two Ng = 32 results close and lets
them qualify before the Ng = 64 results do. Such a signal gives an Ng = 64 ratio about equal
to the Ng = 32 ratio, so the Ng = 32 result is shadowed. The limit of 3/4 lies midway between
the ratio of R64 to R near 1 for Ng = 64 and near 0.5 for Ng = 32, and it does not depend on
the noise, which lowers both ratios alike.

An Ng = 32 result is paired when an Ng = 64 window ended after the previous Ng = 32 window
(or on the same sample), so R64 then comes from nearly the same samples. Window k of
Ng = 32 ends 32·(k + 1) samples before window k of Ng = 64, so every Ng = 32 result is paired
except that of window 1, which follows no Ng = 64 result, and one window in 130 (k = 130, 260
and so on). These cannot acquire. The threshold of 0.6 (39322) separates either guard from
noise on a clean or 35 dB signal.

Timing and fractional offset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first useful sample measured by a window is t = (p + Ng + 1) mod Ns. The average T holds
two fraction bits (T = 4 × samples) and is set to 4t on acquire. On each track it moves
a quarter of the way to the new measurement:

.. math::

   d = 4t - T \text{, wrapped into } [-2N_s, 2N_s) \text{ by adding or subtracting } 4N_s

   T \leftarrow (T + (d \gg 2)) \;\mathrm{mod}\; 4N_s

The reported timing is (T + 2) >> 2, or 0 when T + 2 >= 4Ns. It is the first useful sample
of a symbol, counted modulo Ns from the first sample after the reset.

The reported fractional offset is frac_cfo = -a modulo 2^16, in carriers × 2^16. A signal
received ε carriers above its nominal frequency gives a ≈ 2^16·ε and so frac_cfo ≈ -2^16·ε,
the shift that removes the offset. At exactly half a carrier either sign may be reported.

Status
~~~~~~

The status fields are listed in the following table.

================== ======= ==========================================================
Field              Width   Content
================== ======= ==========================================================
``guard_found``    1       A guard has been acquired
``gi128``          1       Acquired guard, 1 for Ng = 32
``timing``         13      Averaged first useful sample modulo Ns, 0 until found
``frac_cfo``       16      Fractional offset, carriers × 2^16, signed
``corr_metric``    16      Ratio R of the last result used
================== ======= ==========================================================

A window's result reaches the status about 45 clocks after the window's last sample.

Framing
~~~~~~~

The framer counts elementary samples from 0 after the reset. In manual mode (``cfg.manual``)
the guard is Ng = 32 when ``cfg.gi128`` is set and 64 otherwise, and the useful part of symbol
n starts at sample ``cfg.man_timing`` + n·(4096 + Ng). A symbol 0 that would start its guard
before sample 0 is framed from sample 0 on and has no boundary.

In automatic mode nothing is framed until a guard is found. The window is then placed from
the window result that acquired the guard, which came from window k of guard Ng with the
first useful sample t (section `Timing and fractional offset`_). The window is advanced by a
back-off of B = Ng/16 samples into the guard (4 at Ng = 64 and 2 at Ng = 32), so that a
window running up to B samples late takes in no sample of the next symbol. The first
boundary b_0 is the first sample n for which both of the following hold:

* n mod Ns = (t - Ng - B) mod Ns,
* n >= (k + 1)·Ns + Ng/2, which is at least Ng/2 samples after the last sample of the
  acquiring window.

Framing keeps the acquired guard from b_0 on. Later changes of the reported timing do not
move the window, and only slips do. The window result reaches the framer 46 clocks after the
strobe of the last sample of its window, which is 11 samples at the shortest strobe spacing
of 4 clocks. Ng/2 is at least 16 samples, so the rule holds for every spacing. A bound assertion checks that the result
arrives before the strobe of sample (k + 1)·Ns + Ng/2.

Window contents
~~~~~~~~~~~~~~~

Let b_s be the boundary of symbol s and u_s = b_s + Ng + B + v_s, where v_s is +1 for a late
slip at b_s, -1 for an early slip and 0 otherwise (section `Window slips`_). In manual mode
B = 0. The window of symbol s holds the 4096 samples from u_s - B to u_s + 4095 - B. They are
written rotated by B samples, so that the write with ``index`` j carries the sample

.. math::

   x_s[j] = \begin{cases}
            x(u_s + j)        & 0 \le j < 4096 - B \\
            x(u_s + j - 4096) & 4096 - B \le j < 4096
            \end{cases}

Because the guard repeats the end of the useful part, the transform sees the symbol as if
the window started at u_s. The back-off therefore adds no phase ramp across the carriers,
and the pilots, the CPE and the phase slope are the same as for a window at u_s. The window
offset ``woff`` counts slips only, and the timing reference of the clock loop is the
detected timing u_s.

The estimator adds B back in its input derotation (channel estimator, input derotation).
The release descriptor counts ``woff`` from the start of the symbol timeline (probe pass and
release, descriptor), because every slip of the automatic mode follows the signal. The
channel of an automatic symbol whose window sits on the signal is therefore at delay B, as
behind a plain window with a back-off of B in manual mode. A window that runs k samples
late, with k <= B, keeps the first path at delay B - k, inside the class-0 delay band of the
estimator (-1 to 65 samples at Ng = 64).

The back-off is rotated rather than left as a plain early window because a ramp of B samples
spoils the pilot sums of the tracking loop. Over the 30 continual pilots of a window at
carrier 3485, the mean of the unit phasors with the ramp of a window B samples early has a
magnitude of 0.10 for B = 2 and 0.22 for B = 4, against 1 without a ramp, and the slope
of the tracking loop is unambiguous only within about 1.2 samples.

Each sample from u_s on leaves on ``fftw`` one clock after its strobe, with ``index`` 0 to
4095 - B. The B samples before u_s are held and are written with ``index`` 4096 - B to 4095
on the B clocks that follow the write of ``index`` 4095 - B. The last sample of the window is
the one just before the next boundary, so the last held sample may be written in the clock
of that boundary's report. ``start`` is set with index 0, together with the timing
descriptor below.

=========== =========================================================================
Field       Value
=========== =========================================================================
``seq``     0 for the first framed symbol after the reset, then one more per symbol
``woff``    Sum of the window slips applied so far, +c for a late slip of c samples
``gi128``   Guard of the framed symbol
=========== =========================================================================

Boundary reports
~~~~~~~~~~~~~~~~

``loop.boundary`` pulses for one clock, one clock after the strobe of the boundary b_s of
every framed symbol, which is the first sample of its framed guard, and ``loop.period_mark`` in the same way for a period mark. The report
fields of the following table are valid with either pulse and hold until the next report.
Elementary-sample indices count from 0 after the reset or restart and are taken modulo 2^32.

================= ============================================================================
Field             Value
================= ============================================================================
``bnd_framed``    1 for a framed symbol, 0 for a period mark
``bnd_seq``       ``seq`` of the symbol, or the period number k of a mark, modulo 2^16
``bnd_index``     Index of the boundary b_s, or k·Ns for a mark
``bnd_next``      Index of the next boundary, ``bnd_index`` + 4096 + Ng + the slip applied
                  at this boundary (+c, 0 or -c), or (k + 1)·Ns for a mark
``bnd_woff``      ``woff`` of the symbol, 0 for a mark
``bnd_gi128``     Guard of the symbol, 0 for a mark
``bnd_frac``      ``frac_cfo`` of the window result that acquired the guard, 0 for a mark
================= ============================================================================

In automatic mode time is also marked in periods of Ns = 4096 + Ng elementary samples, with
Ng = 32 when ``cfg.gi128`` is set and 64 otherwise. A mark is reported one clock after the
strobe of every sample with the index k·Ns, k = 1, 2, 3 and so on, which is the period tick
of the sequencer, unless that sample is a boundary, which is reported instead. Manual mode
has no marks. The last report therefore always names the latest action point, and because
``bnd_next`` is known at every report, the loop and the sequencer can also name the next
one.

Symbol ratio and peak offset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every framed symbol the unit reports the correlation ratio R and the offset of the
correlation peak against the symbol's last useful sample L_s = u_s + 4095. In automatic mode
L_s comes B samples after the last sample of the window, where the correlation of a signal
at the detected timing peaks. The report fields are listed in the following table.

===================== ====================================================================
Signal                Value
===================== ====================================================================
``loop.ratio``        R, formed as in section `Correlation ratio`_ from M and E of the
                      framed guard at sample L_s
``loop.ratio_offset`` Peak offset d, signed, -2 to +2
``loop.ratio_seq``    Sequence number of the symbol
``loop.ratio_valid``  One-clock pulse, 43 clocks after the strobe of sample L_s + 2
===================== ====================================================================

The peak offset is d = m - L_s, where m is the first sample n of L_s - 2 to L_s + 2 with the
largest Λ(n) of the framed guard. A signal that stays at the framed timing gives d = 0 in
every symbol. A sample lost by the channel moves the peak of every later symbol by -1 at
once, and a doubled sample by +1, whereas a clock offset moves it by one sample only after
many symbols. The symbol in which the jump occurs has a weak peak, and its offset carries
no timing. A late slip moves L_s one sample later and so lowers d by one, and an early slip
raises it, so the loop compares d + ``woff`` from symbol to symbol. A peak outside the search
usually gives the end of the search nearer to it. The window never follows the peak and
moves only by slips.

The report comes long before the symbol's probe pass ends. A symbol with L_s - 2 < 4096,
where the search would start before the sums exist, gets no report, and neither does a
symbol cut by a reset or restart before sample L_s + 2. The lock detectors read R.

Restart
~~~~~~~

A pulse on ``loop.restart`` from the front end resets the correlator, the guard decision, the
status, the framer, the sequence number and any waiting slip, as the datapath reset does.
The first elementary sample after the pulse is sample 0 of the new run, and the first symbol
framed after it has the sequence number 0. A symbol whose useful part was being framed when
the pulse came is cut and never completes.

Window slips
~~~~~~~~~~~~

A one-clock pulse on ``loop.slip_valid`` requests a slip of c = ``loop.slip_count`` samples
(1 to 8), late when ``loop.slip_late`` is set. The request waits for the next boundary, and a
newer request replaces a waiting one. At the boundary a late slip lengthens the guard by c
samples and an early slip shortens it by c, so the useful part and every later symbol move
by c samples, and ``woff`` changes by +c or -c for the symbol of that boundary. A request in
the same clock as the boundary sample is kept for the following boundary. A count of 0 is
taken as 1. The tracking loop requests more than one sample only while it walks to the
signal before its reference.

After an early slip of c the first window sample is b_s + Ng - c, at least 24 samples after
the boundary, so the window never starts before the boundary that reports it.

Verification
~~~~~~~~~~~~

The unit tests in ``dv/ts`` were run with the bound checker ``cpd_ts_chk`` on. The
correlator tests feed a stimulus from ``dv/ts/ts_model.py``: 64-QAM on the 3,600 span
carriers, a 4096-point IFFT, the cyclic prefix, a carrier offset and optional noise, at an RMS
of 4096 per complex sample. The same script computes the expected status from this section,
and the status must match it exactly. The timing must be within one sample of the truth, and
the offset within 0.005 carrier. The table below gives the results.

========================= ===================================== ============ ==============
Test                      Case                                  Timing error Offset error
========================= ===================================== ============ ==============
``ts_corr_g64_clean``     Ng 64, +0.2 carrier, clean            0            -0.00003
``ts_corr_g32_clean``     Ng 32, -0.45 carrier, clean           0            -0.00034
``ts_corr_g64_snr35``     Ng 64, -0.37 carrier, 35 dB           0            0.00012
``ts_corr_g32_snr35``     Ng 32, +0.31 carrier, 35 dB           0            -0.00036
``ts_auto_g32_snr35``     Ng 32, +0.12 carrier, 35 dB, framed   0            0.00051
``ts_corr_g64_half``      Ng 64, +0.5 carrier, clean            0            -0.00003
``ts_corr_fixed_right``   Ng 32, -0.1 carrier, 35 dB, fixed 32  0            -0.00022
``ts_corr_g64_shadow``    Ng 64, +0.2 carrier, clean            0            0.00002
``ts_corr_g32_partial``   Ng 32, +0.82 carrier, clean, T = 0.5  0            -0.00103
========================= ===================================== ============ ==============

``ts_corr_g32_snr35`` also resets the unit once the guard is found and checks that the status
clears and the second run matches the model. Two further runs must find no guard, and their
status must still match the model: noise alone (``ts_corr_noise``, ratio 0.25) and an Ng = 64
signal with detection fixed to Ng = 32 (``ts_corr_fixed_wrong``, ratio 0.999).

In ``ts_corr_g32_partial`` the Ng = 64 result of window 1 lies at 4098 with R = 34173, and
the threshold is 0.5. When window 0 gave results, its Ng = 64 peak at 4096 with R = 65535
shadowed the Ng = 32 result of window 1 and let the Ng = 64 result of window 1 qualify, so
GI 1/64 was acquired.

In ``ts_corr_g64_shadow`` and ``ts_auto_g64_shadow`` the Ng = 32 peaks of windows 1 and 2
both lie at 2957 with R = 65532 and 65530, so the Ng = 32 result of window 2 qualifies at
sample 12383, before the Ng = 64 result of window 2 at sample 12479. The Ng = 64 result of
window 1 has R64 = 65507, so the Ng = 32 result is shadowed and Ng = 64 is acquired at sample
12479. Without the shadowed term both tests fail. Seed 82 was the first of seeds 40 to 130
with this failure. Over 480 Ng = 32 stimuli of the model (seeds 40 to 119, six lead-ins,
clean, 5 symbols) the shadowed term changed no decision.

``ts_framing`` checks every framed sample, index, start, descriptor and boundary against an
independent count for both guards and manual timings of 0, 20, 31, 32, 64, 200, 5000 and
8191, with strobes 5 to 13 clocks apart and a reset in mid-symbol. ``ts_slip`` applies four
late and two early slips of 1 to 8 samples at random points of the symbol for both guards. Both tests also
check every field of every boundary report against the same count (29 and 23 reports).
``ts_restart`` pulses the restart in mid-symbol during manual framing for both guards and
requires framing to start again from sample 0 with the sequence number 0, then checks the
period marks of automatic mode before and after a restart. Every test checks that each
symbol ratio belongs to a framed symbol, and ``ts_auto_g32_snr35``, ``ts_corr_g64_clean``
and ``ts_corr_g64_snr35`` compare the ratios with ``dv/ts/ratio_check.py``, which recomputes
them from the stimulus with the model's arithmetic (3, 6 and 6 symbols, all equal).

The automatic-mode tests (``ts_auto_*``) log every boundary report, write, ratio report and
slip request, and ``dv/ts/framing_check.py`` checks them against the stimulus. It finds the
acquiring window with the model of ``dv/ts/ts_model.py``, places b_0 by the rule of section
`Framing`_, walks the boundaries with the logged slips, and requires every report field, the
value and index of every write of every complete symbol, and every ratio and peak offset to
match exactly. ``ts_model.py`` can also drop or double one sample of the stimulus. The cases
and results are given in the following table, where the start is b_0 less the first sample
after the acquiring window, and the spacing is the shortest strobe spacing in clocks.

========================== ======================================= ======= ===== ===================
Test                       Case                                    Spacing Start Peak offsets
========================== ======================================= ======= ===== ===================
``ts_auto_g32_snr35``      Ng 32, 35 dB                            5       1626  0 0 0
``ts_auto_g64_snr35_gap4`` Ng 64, 35 dB                            4       2156  0 0 0 0
``ts_auto_g32_early_gap4`` Ng 32, b_0 phase one below Ng/2         4       4143  0 0 0 0
``ts_auto_g32_edge_gap4``  Ng 32, b_0 phase equal to Ng/2          4       16    0 0 0 0 0
``ts_auto_g32_edge_slow``  Same, strobes 14 to 21 clocks apart     14      16    0 0 0 0 0
``ts_auto_g64_edge_gap4``  Ng 64, b_0 phase equal to Ng/2          4       32    0 0 0 0 0
``ts_auto_g64_late_peak``  Ng 64, peak on the second-last sample   4       4155  0 0 0 0
``ts_auto_g64_drop``       Ng 64, 35 dB, sample 26,000 dropped     4       2156  0 0 2 -1 -1
``ts_auto_g32_repeat``     Ng 32, sample 25,000 doubled            4       3626  0 0 2 1 1
``ts_auto_g64_slips``      Ng 64, 35 dB, four late, one early slip 4       3456  0 -1 -2 -1 -2 -2 -2
``ts_auto_g32_slips``      Ng 32, four late, one early slip        4       1126  0 -1 -2 -1 -2 -2 -2
``ts_auto_g64_shadow``     Ng 64, clean, Ng = 32 close first       4       2922  0 0 0
========================== ======================================= ======= ===== ===================

In the two slip tests the fourth slip moves the window by three samples, so the log also
exercises a slip of several samples. All twelve tests matched. The window result reached the framer 45 clocks (Ng = 64) and 46
clocks (Ng = 32) after the strobe of the last sample of its window, at most 11 samples at a
spacing of 4 clocks, and the bound assertion on it held. Multipath channels, signals with
clock offset and guard loss are not tested in this unit.
