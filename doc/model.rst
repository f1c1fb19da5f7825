=====================================
Coping-Demod reference model
=====================================

.. sectnum::

Model
-----

The reference model is a Python package in ``dv/model`` that needs NumPy and SciPy. It
holds a DVB-C2 transmitter, a channel, a tuner front-end model, a floating-point receiver
and a bit-true receiver. It is written from ``doc/interface.rst``, its datapath sections and
the reference chapter, never from the RTL. The test cases in ``dv/tests/cases`` are written
by ``dv/model/gen_cases.py`` with fixed seeds at the start of every ``make test`` (target
``cases``), so every run uses files that follow the current model. They are not kept in the
repository.

The modules are listed in the following table.

================= ==============================================================
Module            Content
================= ==============================================================
``c2``            Carrier geometry, (21.47) pilot reference, cell classes, S0, QAM
``tx``            Symbol plan, cell mapping, OFDM modulation
``channel``       Echoes, carrier offset, AWGN, ingress tones, gaps, tuner filter, ADC
``stimulus``      Transmitter, channel and tuner chain for one case
``rx_float``      Floating-point receivers at known timing and with own acquisition
``bt_fe``         Bit-true front end
``bt_ts``         Bit-true time synchronizer status and manual framing
``bt_fft``        Bit-true FFT engine
``bt_pilot``      Bit-true class streams, reference table and CP list
``bt_acq``        Bit-true preamble vote, comb check and descriptor
``bt_loop``       Bit-true common phase error
``bt_est``        Bit-true channel estimator core and noise variance
``bt_est2d``      Bit-true symbol timeline, time interpolation and filter class
``bt_eq``         Bit-true equalizer
``bt_fmt``        Bit-true cell formatter
``bt_meas``       Bit-true CIR slot and measurement unit, over the cells not erased
``bt_chain``      Bit-true chain from input samples to output beats
``bt_seq``        Bit-true automatic acquisition and tracking
``regs``          Register header parser and register script lines
``regmap``        Register script of a case
``gen_cases``     Case generator
``check_fft``     Drained cells of an FFT unit test against the bit-true FFT
``check_loop``    Dumped passes of a loop unit test against the bit-true CPE
``compare_beats`` Output beats of a top-level run against a case
``selftest``      Self-check of the model
================= ==============================================================

Transmitter
-----------

Each symbol is built over every carrier from KMIN to KMAX. Cell classes follow the
interface specification without the span margin, which the transmitter does not know.
Pilots are real, 7/3 with the sign of r_k, on edge, continual and scattered positions.
Data cells are square QAM from 16 to 4096 points at unit average power. Reserved cells
carry random QPSK at unit power, and notched and out-of-signal carriers are zero. A
preamble carries random QPSK at unit power on every live carrier and no data-symbol
pilot. The first data symbol gets l mod 4 = ``MAN_LMOD``, and l restarts at 0 after a
preamble.

The signal is generated at OVERSAMPLE times the elementary rate (4 for 8 MHz, 8 for
6 MHz) with a 4096·OVERSAMPLE point inverse DFT and a cyclic prefix of Ng·OVERSAMPLE
samples. Every carrier has phase 0 at the start of its symbol's useful part. By default
the whole signal is built and the window centre carrier k_c = WINDOW_START + 1704 is mixed
to 0 Hz. This leaves symbol j with the mixer phase -k_c·(Ng + j·(4096 + Ng))/4096 turns,
which is applied per symbol and is exact because k_c is an integer. Consecutive symbols
therefore differ by k_c·Ng/4096 turns, as a real mixer makes them. The window-only
construction keeps the window's carriers and no mixer phase, and it is used for comparison
only.

A data symbol before and after the framed symbols keeps the signal continuous. The stimulus
starts 96 elementary samples before the guard of framed symbol 0, so the useful part of
framed symbol n starts at elementary sample 96 + Ng + n·(4096 + Ng). Elementary sample m
lies at input sample m·STEP/2^28 of the stimulus, as the front end counts it. Stimulus
sample 0 must therefore be the first sample accepted after the datapath reset ends.

Tuner front end
---------------

The tuner filter is a linear-phase Kaiser FIR at the generation rate, odd length and
centred, so it adds no delay. Its figures are given in the following table.

====================== ======================= ====================================
Figure                 Value                   Note
====================== ======================= ====================================
Pass band              \|f\| <= 1800 carriers  Processing span
Stop band              \|f\| >= 2096 carriers  Aliases from 2296 carriers up land in
                                               the span, less a 50-carrier offset
                                               and the resampler's image band
Stop-band attenuation  75 dB design            Specification asks for 60 dB
Measured from 2246     80.7 dB (8 MHz),
carriers               81.1 dB (6 MHz)
Pass-band ripple       0.0015 dB
Length                 261 taps (8 MHz),
                       519 taps (6 MHz)
====================== ======================= ====================================

The ADC takes input sample n at generation-rate time start + n·D/(1 + ppm·10^-6) with
D = 2 (8 MHz) or 3 (6 MHz). Fractional instants are interpolated with a Kaiser-windowed
sinc of 48 taps, which is accurate to well below the quantization noise because the signal
is oversampled four times at that point. The stimulus is scaled so that the RMS of I and of
Q is 1/8 of full scale (256 LSB), rounded to the nearest integer and clipped to 12 bits.
The number of clipped samples is recorded in ``meta.json``.

Channel
-------

The channel acts at the generation rate in the order of the following table, ahead of the
tuner filter.

=============== ============================== ==============================================
Impairment      Parameter                      Definition
=============== ============================== ==============================================
Echoes          ``echoes``: delay, dB, degrees Delay in elementary samples, may be fractional
                                               (band-limited delay)
Carrier offset  ``cfo``                        Carriers, positive moves the spectrum up
AWGN            ``snr_db``                     Es/N0 of a unit-power data cell in one bin
Ingress tones   ``tones``: carrier, dB         Absolute carrier (may be fractional), power
                                               against a unit-power data cell
Clock offset    ``ppm``                        ADC clock frequency error
Sample slips    ``slips``: index, +1 or -1     From that input sample on, +1 skips one input
                                               sample and -1 repeats one
Timing jumps    ``jumps``: index, samples      From that input sample on, every sample is
                                               taken that many elementary samples later
Gaps            ``gaps``: index, length        The signal is off for that many input samples.
                                               Noise and tones continue
Noise in gaps   ``gap_noise_db``               AWGN in the gaps only, in dB against a
                                               unit-power data cell in one bin
Input level     ``level_db``                   Stimulus RMS in dB above 1/8 full scale
=============== ============================== ==============================================

Slips, jumps and gaps are given in input samples and act on the sampling instants, so they
follow the clock offset. The gate of a gap is applied at the generation rate before the
noise, and the stimulus is scaled on the samples outside the gaps.

An automatic case may start anywhere. Its lead-in (``lead_in``, fractional allowed) is the
number of elementary samples from the first stimulus sample to the guard of the first
sent symbol after the lead-in symbol, and may be up to one symbol. A signal several windows
wide is cut at the generation band (``band_cut``), which lies far outside the tuner's stop
band.

Floating-point receiver
-----------------------

The floating-point receiver works at known timing and offset. It multiplies input sample n
by exp(-j·2·pi·NCO·n/2^24), takes elementary sample m at input position m·STEP/2^28 (a
windowed-sinc interpolator where the position is fractional), transforms the 4096 samples
from ``MAN_TIMING`` + n·(4096 + Ng) and maps the bins to the span. A symbol whose continual
pilots carry less than 2.5 times the mean window power is a preamble.

The channel of a data symbol is a least-squares fit of a delay-limited response to the
edge, continual and scattered pilots of each segment, a segment being a run of live
carriers between signal edges and notches. The fitted delays run from the back-off less 6
samples to the latest echo plus 6 samples, capped at 90% of the alias limit of the Dx·Dy
grid, with a small ridge term. Pilots whose residual exceeds 30 times the median are
dropped and the fit is repeated, so an ingress tone on a continual pilot does not bend the
estimate. Data cells are equalized by Y/H. The noise variance is the pilot residual power
times (7/3)^2 over the remaining degrees of freedom, and the weight is
4·10·log10(abs(H)^2/sigma^2), rounded and clipped to 0 to 255.

A second floating-point receiver (``receive_design``) runs the algorithms of the datapath
sections with exact arithmetic: the common phase error of the continual pilots with the
same outlier rule, least-squares values on the Dx·Dy grid including the span margins,
segment grid sequences with virtual points that continue the end pilots' phase slope or
come from the span-end predictor, the class-0 filter rows, the continual-pilot noise
variance and a zero-forcing division. It is the reference for comparing the design with a
floating-point model of its own algorithm.

The MER is 10·log10 of the sent data-cell power over the error power, taken over every
data cell of every data symbol against the sent cells. The delay-fit receiver is not the
design's estimator, so its MER is a bound for a good frequency-only receiver on the same
samples.

Automatic floating-point receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``AutoReceiver`` acquires and tracks the stimulus of an automatic case on its own, from the
first input sample, so that the design's MER can be compared with a receiver that sees the
same samples. It follows the steps of the design, not its arithmetic.

1. The input is resampled at the nominal step and correlated with itself 4096 samples
   later. Windows of Ns samples for both guards give a peak, a ratio and an angle as in the
   time synchronizer's section. Two consecutive windows of one guard above a ratio of 0.6
   with peaks within 4 samples acquire that guard, unless the other guard qualified with a
   larger ratio.
2. Framing starts on the first guard sample at least 8 samples after the deciding window.
   The FFT window starts Ng/16 samples into the guard, as the design's back-off.
3. The fractional offset is applied from symbol 1 and the integer offset, the shift of
   -50 to +50 carriers that puts the most power on the continual pilots of symbol 1, from
   symbol 2.
4. From symbol 2 every symbol whose continual pilots carry less than 2.5 times the mean
   power is a preamble. The frame phase is the scattered-pilot comb with the most power,
   and a later mismatch is taken after two agreeing symbols.
5. Two consecutive data symbols with the same step give the drift of the window and the
   phase advance, both from the continual pilots. The phase advance less the window's phase
   step and the NCO's own advance is the residual offset. The NCO word takes all of the
   first residual and half of each later one. The window moves back by the whole drift at
   the next boundary, and the step takes all of the first drift and half of each later
   one. A drift above 0.25 samples after the first is taken as a jump and moves the window
   only. This follows the design's fast update, carrier start and jump updates.
6. Lock is two consecutive measurements with a residual below 1/64 turn and a drift below
   0.1 samples. Loss of lock is three bad measurements in a row, or three symbols in a row
   that look like preambles or whose guard correlation at the framed position is below 0.4.
   The receiver then starts again from the next boundary, and it also starts again when it
   is not locked 12 symbols after framing.
7. A symbol is released when it is framed while locked and its guard correlation at the
   framed position reaches 0.6, the guard threshold of the automatic cases. This follows
   the design, which drains nothing before the loops have closed and drops a symbol whose
   own ratio is below the threshold.

The channel of each data symbol is the delay fit of the previous section over delays from
the back-off less 6 to the echo spread plus 6. Because clock tracking leaves the window at
a fractional position, the fitted delays are offset by the fractional part of the strongest
path's delay, which is found from the pilots. Without this offset a window 0.33 samples off
the grid loses 11 dB on a clean signal. Interpolation of the input uses a 96-tap Kaiser
sinc tabulated on 1024 phases, with an error near -107 dB on a band of 0.22 of the input
rate.

Each data symbol is mapped to the sent symbol whose guard is nearest to its boundary, using
the sampling instants of the stimulus. The MER of every symbol and whether the receiver
released it are written to ``meta.json``, and the float MER of a case is taken over the
released symbols.

Bit-true receiver
-----------------

The bit-true stages follow the datapath sections of the interface specification step by
step, and each stage is a function of its own so that a unit testbench can call it. The
Farrow coefficients, the estimator's filter rows and its span-end predictor are taken from
the generator scripts that the sections name. The self-test rebuilds the predictor from its
description in the estimator's section and requires the same table. The sine, twiddle,
reciprocal, logarithm and arctangent tables are rebuilt from the formulas in the sections.
The following table gives the state of each stage.

================ ==============================================================
Stage            State
================ ==============================================================
Front end        DC, IQ and AGC loops with the DC hold of the word in use and the
                 DC reports of the held pilot, NCO, Farrow, and in automatic mode
                 the word, step and position-step loads at boundaries and the
                 restart at input J_r
Time sync        Correlator, window peaks from window 1 on, guard decision,
                 timing average, status, manual framing, and in automatic mode
                 the framing start, the back-off and slips
FFT              Complete, with the block exponent
Pilot classes    Complete: class rule, margin pilot signs, reference table, CP list
Probe pass       Preamble vote, scattered-pilot comb check, l and flush, integer
                 offset search, drop rule with the judging point, the release
                 point and the ratio drop, remeasure flag, which every preamble
                 also sets
Tracking loop    Raw and framed CPE and slopes in the frame of the last slope
                 update, with the ramp of their own slope removed, the manual
                 CPE with the ramp of its coarse timing removed, the
                 consistency test of the CPE sum and the screen of a manual
                 pass, the pilot drift against the
                 frame pilots, coarse timing, walk slips of up to eight
                 samples, the carrier loop start, the clock loop with its held
                 zero, the pull-in, the two fast updates and the position steps
                 of jump updates, posts, slips
Sequencer        State walk, timeouts, lock detectors, restart
Estimator        Complete in both modes: margins, span-end prediction, pilot
                 outliers and the held pilot, noise variance with the span-end
                 residual rule, the level-ratio fall of the group states, the
                 median start of the global state and of R, the continuous CP
                 limit, the spread term of pilots that stand out and the
                 residuals left out next to them, the mean at off-grid
                 continual pilots, symbol timeline, time interpolation and the
                 filter class from the measured spread
Equalizer        Complete for data and preamble cells
Formatter        Complete
================ ==============================================================

The manual chain (``bt_chain``) runs with the loops open and the window offset 0. It judges
and counts every framed symbol, and when the AGC gears run it keeps symbols 0 and 1 from the
back end where their useful part starts before elementary sample 5120. Such a symbol is
marked ``dropped``, gets no cells, and is listed in ``agc_dropped`` of ``meta.json``. The
automatic chain (``bt_seq``) runs the acquisition, the loops and the sequencer from the
first input sample and starts a fresh run at every restart, as the front end does. The CPE
consistency test of both chains compares a pass with the last pass of a symbol that is not
a preamble. A restart clears that pass, and the pass of a stale symbol of the old run,
which opens after the restart, serves the first pass of the new run. The
release waits 32 clocks for the CPE as the top level is built, so every descriptor
carries the CPE of its own symbol, preambles included. In frequency-only mode both chains
estimate each symbol as soon as it is released, and the front end forms the ratio of the DC
report of its held pilot after the boundary of the next symbol and applies it at the
boundary four symbols later (eight in two-dimensional mode). The front end judges the carrier near 0 Hz by the word and by the guard in use, which is
the guard of the run from the first framed boundary on. The loop's pass leaves out the
carrier given to the estimator under the word in use from the boundary after the symbol.
The estimator takes the hold terms of the symbol's own window (held carrier, distance and
phase steps), those of the word in use from the symbol's boundary to the next one, also for
a symbol that a restart or idle flush emits. It forms ``term_zone`` from the same word and
the age q in use at the input sample under the last output of the symbol's window, which is
the q kept at sample J of the symbol's own boundary, or 0 after the reset or restart for the
first symbol. The DC gears of the front end start at J of the first boundary that the chain
reports to it, so ``bt_fe.front_end``, which sees no boundary, keeps the slowest gear
throughout. The automatic chain takes a boundary or a
period mark only once its own first sample is formed, so a symbol whose next boundary never
comes, because the input ends, is treated as not held. The shares of the DC report come from ``scripts/gen_fe_dc_gain.py``,
whose entries are kept in ``build/model`` under the generator's digest, because it takes
about a minute. The automatic chain drops every report of a symbol framed in an earlier
run, since such a report reaches the front end before the new run frames its first symbol.
The manual chain then runs the front end to the end of the input, so the DC estimate that
``FE_DC_STAT`` shows after the stream is known.

Each probed symbol of the automatic chain gets one outcome of the release and drop table
in the automatic acquisition section: ``unjudged`` before F, ``held`` from F to R - 1,
``ratio`` from R on when its correlation ratio is below the guard threshold, ``drained``
otherwise, and ``stale`` for a symbol of the old run that a restart cut off. Only drained
symbols reach the back end. ``release_hold`` in the configuration is ``TIMEOUT_B.HOLD``.

The FFT and loop stages have been compared with the dumps of their unit tests.
``check_fft.py`` runs in the folder of an FFT unit test and ``check_loop.py`` in that of a
loop unit test, and each exits nonzero on any difference.

Cases
-----

Format
~~~~~~

Each case folder holds the files of the following table.

================ ==========================================================================
File             Content
================ ==========================================================================
stimulus.hex     One input sample a line, ``III QQQ``, 12-bit two's complement in hex
regs.txt         Register script: ``W addr data``, ``R addr expected mask``, ``# comment``,
                 addresses from ``include/cpd_regs.h`` at generation time. Enable is last
tx_cells.txt     Every data cell that must leave, in output order: ``seq k re im`` of the
                 sent unit-power cell, with five decimals
expected.txt     Bit-true output beats: ``tdata tuser tlast``, TDATA and TUSER in hex
final_regs.txt   Reads after the stream, where the case has them: ``R`` lines and
                 ``RN addr expected tolerance``, which holds each signed 16-bit half of
                 the read within the tolerance of that of the expected value
meta.json        Parameters, cells per symbol, MER figures, register values, seed
================ ==========================================================================

The cell values of ``tx_cells.txt`` are rounded to five decimals. The rounding error lies
near -108 dB of the cell power, so it changes a measured MER of 60 dB by less than 0.001 dB.

The register script holds the datapath in reset, writes the window, KMIN, KMAX, the
notches, the manual values, the front-end controls and the preamble threshold, loads S0
where the case uses it, reads back a few fields and finally sets ``CTRL.ENABLE`` together
with ``CTRL.RC_ENABLE``. The values that every case writes are given in the following
table.

====================== =========== =======================================================
Field                  Value       Reason
====================== =========== =======================================================
MANUAL                 1           Known timing and offset
MAN_TIMING             96 + Ng - b Back-off b = 4 samples, 0 in the ``backoff0`` cases
MAN_STEP               2.0 or 8/3  Times (1 + ppm·10^-6) with a clock offset
MAN_NCO                offset      Carrier offset / (4096·STEP)·2^24
DC_SHIFT, IQ_SHIFT     12          The reset value, written so that no case depends on it.
                                   A DC shift of 6 takes 10 dB off the clean bit-true MER,
                                   because the DC loop notches the centre carrier at 0 Hz
AGC_SHIFT              12          The reset value. A shift of 8 takes 16 dB off, because
                                   the gain follows the OFDM envelope within a symbol
AGC_GAIN, AGC_TARGET   1.0, 2896   The stimulus level, so the gain stays near 1.0
ACQ_THRESH.PREAMBLE    3.0         Between the CP power ratio 49/9 and 1
====================== =========== =======================================================

With all three shifts at 4 the clean bit-true MER of ``clean_gi64_qam4096`` is 25.4 dB,
against 55.1 dB with the values above and 56.5 dB with all three loops overridden.

The cases are listed in the following table with the MER that the generator measured for
the delay-fit receiver (Fit), the design's algorithm in floating point (Design) and the
bit-true chain. All are at 8 MHz unless stated and have five framed symbols
(``DDDDD`` unless stated).

=========================== ======= ============================================ ===== ====== ========
Case                        Release Content                                      Fit   Design Bit-true
=========================== ======= ============================================ ===== ====== ========
clean_gi64_qam4096          1       GI 1/64, 4096-QAM, window-wide signal        58.4  56.6   55.1
clean_gi128_qam4096         1       GI 1/128, 4096-QAM                           58.3  57.1   55.8
clean_gi64_backoff0         1       GI 1/64, back-off 0, no mixer phase step     53.5  52.5   51.6
clean_gi128_backoff0        1       GI 1/128, back-off 0, no mixer phase step    54.8  53.7   53.0
wide_signal_gi64            1       KMIN 700 below the window, KMAX 650 above    56.4  53.9   53.2
notch_s0_gi64               1       S0 loaded, RC enable, two notches with       55.1  54.3   53.3
                                    borders off the pilot combs, one on CP 2424
preamble_gi64               1       Preamble between data symbols, 1024-QAM      58.4  56.5   54.8
s0_unloaded_gi128           1       S0 never written, RC enable 0, signal        58.2  57.7   56.4
                                    inside the window, 256-QAM
awgn35_offsets_echo_gi64    2       35 dB, +50 carriers, +100 ppm, -10 dB echo   32.9  32.7   32.6
                                    at 57.6 samples, manual values set to match
half_carrier_gi64           2       +0.5 carrier, removed by the NCO word        58.5  56.6   55.1
ingress_cp96_gi64           2       Tone 10 dB above a data cell on CP 96        57.7  28.5   55.3
long_echo_gi128             3       -20 dB echo at 40 samples, beyond the guard  18.1  17.0   17.0
lmod_wrong_gi64             2       MAN_LMOD 2 above the sent l mod 4 until a    58.5  56.7   -9.0
                                    preamble, ``DDPDD``, 256-QAM
clean_6mhz_gi64             3       6 MHz, GI 1/64                               58.4  56.6   55.7
=========================== ======= ============================================ ===== ====== ========

MER figures are in dB over the data cells of the data symbols. A case has no mixer phase
step when k_c·Ng is a multiple of 4096. In manual mode the comb check corrects nothing, so
the two data symbols of ``lmod_wrong_gi64`` before its preamble are equalized from the
wrong scattered pilots. Their cells are listed in ``tx_cells.txt`` at the positions that
the design emits, with the sent values (pilots included). Those symbols set the case's MER,
while the two symbols after the preamble reach 51.3 dB and 53.6 dB.

The ``meta.json`` of each case also gives the cells per symbol, l mod 4 per symbol, the
mixer phase step between symbols (``phase_step_turns``), the bit-true MER and median weight
per data symbol, the bit-true descriptor fields of every symbol (l, flush, CPE, block
exponent and the decided comb) and every register value that the script writes.

Only the first cells of the first data symbol after the datapath reset have no noise
measurement and leave with weight 0. On the clean cases of the table above other than
``lmod_wrong_gi64``, the median weight of a data symbol lies between 46.8 dB and 57.3 dB and
within 3.9 dB of the symbol's bit-true MER, ``wide_signal_gi64`` included.

Two-dimensional cases
~~~~~~~~~~~~~~~~~~~~~

The cases with ``est_2d`` set are listed in the following table with the bit-true MER. All
are manual, 4096-QAM and have ten framed data symbols unless stated. Their ``meta.json``
also gives the output order, the flushed symbols and the filter class of each data symbol
(``est2d_fclass``).

=============================== =================================================== ========
Case                            Content                                             Bit-true
=============================== =================================================== ========
est2d_clean_gi64, _gi128, _6mhz Clean                                               53.6,
                                                                                    53.1,
                                                                                    54.1
est2d_clean_w7212_gi64          Clean at WINDOW_START 7212, signal 400 carriers     53.0
                                past both window ends, mean continual-pilot phasor
                                0.052 under the ramp of the back-off
est2d_clean_w9316_gi64, _gi128  The same at WINDOW_START 9316, phasor 0.016         52.2,
                                                                                    53.4
est2d_frame_one_preamble        ``DDDDDDDDPDDDDDDDD``, 1024-QAM                     50.7
est2d_frame_three_preambles     ``DDDDDDPPPDDDDDDDD``, 1024-QAM                     44.3
est2d_short_frame_gi64          ``DDDDDPDDPDDDDDD``, three flushes, 1024-QAM        51.7
est2d_short_frame_awgn30_gi64   The same at 30 dB                                   29.4
est2d_long_echo_gi128           -10 dB echo at 40 samples                           29.0
est2d_notch_s0_gi64             S0 loaded, a notch with borders between pilots      52.3
est2d_notch_gi128               A notch with borders between pilots                 52.8
est2d_outer_echo_gi128          -10 dB echo at 28.8 samples (90% of the guard)      42.4
fo_outer_echo_gi128             The same case in frequency-only mode                30.0
est2d_awgn35_echo_gi64          35 dB, -10 dB echo at 57.6 samples                  34.1
est2d_echo_midrun_gi64          -10 dB echo at 57.6 samples from symbol 6 of 14     24.1
est2d_echo_step_gi64            35 dB, -6 dB echo at 80 samples from symbol 8 of 16 19.3
fo_echo_step_gi64               The same case in frequency-only mode                4.7
=============================== =================================================== ========

The last three cases change the channel within the run. The echo of ``est2d_echo_step_gi64``
lies past the guard, and the CIR delays wrap at 512 bins (42.7 samples at GI 1/64), so the
echo reads as an early path 5.3 samples ahead of the main one and class 3 is kept. The MER
of the symbols after the change therefore stays near 23 dB against 33 dB before it, and the
weights must fall with it. The time interpolation mixes pilots from both sides of the change
on symbols 5 to 10, which reach 12.3 dB to 25.6 dB. In frequency-only mode the same echo
lies outside the class-0 band, so the MER falls from 34 dB to about 1.5 dB from symbol 8 on.

Automatic cases
~~~~~~~~~~~~~~~

An automatic case (``auto_*``) sets ``CTRL.MANUAL`` to 0 and ``CTRL.GUARD_AUTO`` to 1, writes
the nominal step, an NCO word of 0 and a guard threshold of 0.6 (39322), and leaves the loop,
lock and timeout registers at their reset values. Its stimulus starts at an arbitrary point
of a symbol, so the receiver must find the guard, timing, both offsets and the frame phase
itself. The files differ from those of a manual case as follows.

================ ==========================================================================
File             Content
================ ==========================================================================
tx_cells.txt     Every data cell of the window for every sent data symbol, ``tx k re im``,
                 where tx counts the sent symbols after the lead-in symbol
expected.txt     Beats of the bit-true automatic receiver (``bt_seq``), written only when
                 it is present
meta.json        ``auto`` true, ``bit_true``, ``measured_by``, the sent symbols and their
                 l mod 4, the bit-true kinds and cells by sequence number (``-`` and 0 for
                 a symbol never released), ``tx_of_seq``, the released symbols in release
                 order (``release_seq``, ``release_run``, ``release_cells``,
                 ``release_kinds`` and ``release_tx``), every probed symbol in pass
                 order with its outcome (``probe_seq``, ``probe_run``, ``probe_kinds``,
                 ``probe_outcome``, ``probe_release``, ``probe_tx``), F, L and the first
                 drained symbol of each run (``release_points``), the bit-true
                 sequencer events, the float receiver's acquisitions and its error
                 per sent symbol
================ ==========================================================================

A case whose ``bit_true`` is false has no expected cells, and its cell check fails. A case
with ``measured_by`` set to ``events`` is judged by the interrupt events that the testbench
reads. Its cells are still compared with the bit-true beats, which are usually none.

A restart starts the sequence numbers again at 0, so the lists by sequence number hold only
the last run that released each number. The scoreboard and the cell checker therefore match
every output symbol, in order, to the next release of the model with the same sequence
number and kind, and a step back in the symbol count is accepted only where the model's run
changes. In two-dimensional estimation a preamble may leave ahead of held data symbols, so
the count must then rise within each kind only.
The output symbols of each kind must also be the drained symbols of that kind in pass
order. An output symbol that is not the next drained one but equals a symbol that the model
dropped since the previous match fails as a dropped symbol that reached the output, with
its run and outcome. A case without the probe lists fails this check.
An overrun drop shows as a release that is skipped. The scoreboard reads COUNT_OVERRUN at the
end and expects that many symbols fewer. The checker maps each output symbol to
its sent symbol by ``release_tx`` and otherwise by the sent symbol with the same carriers and
the smallest error. A wrong symbol lies near 0 dB, so the choice is unambiguous. The MER
against the float receiver is taken on both sides over the sent symbols that the design
delivered and that the float receiver released, so an unconverged reference never lowers
the bar.

The automatic cases are listed in the following table with the float receiver's MER over
its locked data symbols. All are 8 MHz at GI 1/64 and 4096-QAM unless stated. The window of
``narrow`` cases is the tuning window of ``preamble_gi64`` with the signal filling it, and
``wide`` cases have 400 carriers of signal beyond each window edge.

=========================== ==== ================================================= ===== =====
Case                        Sent Content                                           Lead  Float
=========================== ==== ================================================= ===== =====
auto_awgn35_gi64            28   35 dB, +50 carriers, +100 ppm, -10 dB echo at      2213  33.7
                                 57.6 samples, wide, preamble at 10
auto_awgn35_gi128           28   As above at GI 1/128, echo at 28.8 samples         912   33.2
auto_awgn35_6mhz_gi64       24   As above at 6 MHz, preamble at 9                   3050  33.9
auto_echo_clean_gi64        28   As auto_awgn35_gi64 without the noise              2213  44.5
auto_echo_clean_0ppm_gi64   28   As above at 0 ppm                                  2213  50.5
auto_first_cell             26   +50 carriers, +100 ppm, preamble in FILL, wide     3002  55.2
auto_clean_gi64             26   +3.3 carriers, +20 ppm, preamble at 12, narrow     1234  57.3
auto_half_carrier           24   +0.5 carrier exactly, narrow                       517   58.5
auto_slip_drop              26   +7.3 carriers, one input sample skipped at 40% of  2750  19.5
                                 sent symbol 16, narrow
auto_slip_repeat            26   As above, one sample repeated at 60% of symbol 16  2750  19.4
auto_release_hold           26   As ``auto_clean_gi64`` with ``TIMEOUT_B.HOLD`` 2   1234  53.3
auto_jump_small             30   +5.6 carriers, sampling one sample earlier from    2750  10.6
                                 the middle of sent symbol 20, narrow
auto_signal_gap             38   +11 carriers, signal off for three symbols from    1900  57.8
                                 30% of sent symbol 12 with noise 40 dB down in
                                 the gap, narrow
auto_short_gap              30   40 dB, +11 carriers, signal off for two symbols    1900  39.8
                                 from the guard of sent symbol 18, narrow
auto_timing_jump            40   -4 carriers, sampling 1500 samples later from the  1900  58.4
                                 middle of sent symbol 12, narrow
auto_overrun                28   +2 carriers, a preamble after every five data      100   58.6
                                 symbols, narrow
auto_clean_6mhz             22   6 MHz, -1.7 carriers, narrow                       700   57.8
auto_noise_only             16   Noise only, measured by events                     0     none
auto_int_m51, auto_int_p51  22   -51 and +51 carriers, measured by events           1500  none
auto_int_m50, _p0, _p50     22   -50, 0 and +50 carriers, narrow                    1500  58.0 to 58.5
auto_window_0 to _3         22   Four adjacent windows of one signal from carrier   1111  53.2 to 55.2
                                 10724, +0.2 carrier
auto_frac_quarter,          34   +2.7 carriers, a quarter and a half elementary     1234  57.6, 57.4
auto_frac_half                   sample off the grid, preamble at 8 and 21,
                                 narrow, registers at reset
auto_ppm_p20, _m20          34   +3.3 carriers, +20 and -20 ppm, otherwise as       1234  58.1, 57.8
                                 above
auto_relock_noise           47   +3.3 carriers, noise at the signal's power for     1234  58.5
                                 five symbols from 30% of sent symbol 15, as above
auto_slip_guard_cp          30   +4.94 carriers, one input sample skipped 89        2750  57.5
                                 samples into sent symbol 22, window 187752
                                 (centre on continual pilot 2016), registers at
                                 reset
auto_slip_useful            34   +0.95 carriers, one input sample skipped 2,165     2750  22.8
                                 samples into sent symbol 22, window 800291,
                                 registers at reset
auto_slip_held_late         30   +4.94 carriers, 0.49 sample off the grid and held  2750  57.3
                                 late, one input sample repeated 89 samples into
                                 sent symbol 22, window 187077 (pilot centroid 277
                                 bins below the centre), registers at reset
auto_slip_held_early        30   As above, 0.51 sample off the grid and held 0.49   2750  57.6
                                 sample early, one input sample skipped
auto_input_stop             24   +2 carriers, input cut after the last sample that  1500  58.0
                                 the window of sent symbol 20 needs, narrow,
                                 registers at reset
auto_slip_held_late_w185929 30   As ``auto_slip_held_late`` at window 185929,       2750  59.1
                                 where a window 0.99 sample off gives the largest
                                 CPE error
auto_walk_m20               34   +3.3 carriers, -20 ppm, window 457822, a coarse    1499  60.2
                                 walk before the clock reference, frames of 12
                                 from sent symbol 2, registers at reset
auto_walk_m20_frame40       43   As above with one frame of 40                      1499  60.3
auto_offset_echo_2d         34   -3.04 carriers, -8 dB echo at 23 samples (0.41     2751  50.9
                                 turn), two-dimensional, window 317159, preamble
                                 at 8 and 21, registers at reset
auto_awgn35_w205195,        34   35 dB, +50 carriers, +100 ppm, -10 dB echo at      3612  34.0
auto_awgn35_w457822,        34   57.625 samples, windows 205195, 457822 and 93456   1186  33.9
auto_awgn35_w93456          40   with 400 carriers of signal beyond each edge,      202   33.7
                                 first preamble at 17, 17 and 6, frames of 16,
                                 registers at reset
=========================== ==== ================================================= ===== =====

The lead-in (Lead) is in elementary samples and the MER (Float) in dB. A case with its
registers at reset writes only the window, the signal's carriers and the mode. Its input
lies at the usual RMS of 1/8 full scale, 3 dB below the level at which the preset gain
meets the AGC target at reset (4096). The cut of ``auto_input_stop`` is the shortest input with which
the bit-true receiver still decides sent symbol 20, and it is written to ``meta.json``
(``input_cut``). The MER of the slip
and jump cases includes the symbols that hold them. ``auto_overrun`` names the sequence numbers
14 and 16 as drop variants: when the bit-true receiver models an overrun drop
(``drop_seqs``), the generator writes ``expected_drop_14.txt`` and ``expected_drop_16.txt``.

The preamble of ``auto_first_cell`` is placed by the generator. It runs the bit-true
receiver on an all-data signal, takes the first drained symbol framed in FILL, and moves the
preamble by up to three symbols until the first drained preamble is framed in FILL. A
preamble held back before the release point does not count, because it never leaves. The state found is
written to ``meta.json`` (``preamble_state_seen``), and the test fails when it is not FILL.

Automatic top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~

Every automatic test replays its case in ``tb_cpd_top`` and then reads IRQ_STATUS. Each
test names the events that must be set (``+expect_events``) and those that must not be
(``+forbid_events``). The tests are listed in the following table with what they require
besides bit-exact cells and their events.

=============================== =================================================================
Test                            Requirement
=============================== =================================================================
top_auto_awgn35_gi64, _gi128,   MER no more than 0.5 dB below the float receiver's on the same
top_auto_awgn35_6mhz_gi64       sent symbols, a data cell with a nonzero weight within 24 symbols
                                of the enable, TREADY high on 50% of cycles
top_auto_echo_clean_gi64,       MER no more than 0.5 dB below the float receiver's on the same
top_auto_echo_clean_0ppm        sent symbols
top_auto_echo_clean_vs_0ppm     MER of auto_echo_clean_gi64 no more than 0.5 dB below the
                                model's on auto_echo_clean_0ppm_gi64 over the same sent symbols
top_auto_first_cell             A data cell with a nonzero weight within 24 symbols of the
                                enable, every symbol at least 45 dB, the preamble framed in
                                FILL
top_auto_int_m50, _p0, _p50     LOCK, no TIMEOUT, MER at least 45 dB
top_auto_int_m51, _p51,         TIMEOUT, never LOCK (nor GUARD without a signal)
top_auto_noise_only
top_auto_half_carrier,          MER at least 45 dB
top_auto_clean_gi64
top_auto_slip_drop, _repeat     Sent symbols 15 and 17 and every symbol after 16 at least
                                45 dB, no LOCK_LOST
top_auto_jump_small             Sent symbols 19 and 22 at least 45 dB each, no LOCK_LOST. The
                                jump lies in symbol 20, and the window follows it from 22
top_auto_soft_reset_acq,        Reset 75,000 clocks after the enable, before any cell. The
top_auto_hard_reset_acq         replay's first sample (soft) or an ignored strobe (hard) and an
                                APB access fall in the first cycle after the reset
top_auto_soft_reset_track,      Reset after 3,000 beats, held beat and APB access in the first
top_auto_hard_reset_track       cycle after the reset as in the manual tests
top_auto_signal_gap             LOCK_LOST and a new LOCK, every symbol at least 45 dB
top_auto_timing_jump            LOCK_LOST and a new LOCK, MER at least 45 dB
top_auto_window_0 to _3         LOCK and MER at least 45 dB in each window
top_auto_overrun_preamble,      TREADY low for 63,000 clocks from the first beat of symbol 12
top_auto_overrun_data           or 14. Exactly one symbol is missing, a preamble or a data
                                symbol, and the cells match the model run without it
top_auto_clean_6mhz_ready20     TREADY high on 20% of cycles, MER at least 45 dB
top_auto_release_hold           The first output symbol is the model's first drained symbol
                                (R = L + 2), and the symbol count shows as many symbols
                                dropped before and after it as the model drops
top_auto_short_gap              LOCK, no LOCK_LOST. The two symbols of the gap are dropped for
                                their ratio, and the next data symbol takes l from its comb at
                                once, as the bit-exact cells show
top_auto_frac_quarter, _half,   LOCK, no LOCK_LOST, a data cell with a nonzero weight within 24
top_auto_ppm_p20, _m20          symbols, every symbol at least 45 dB
top_auto_relock_noise           LOCK_LOST and a new LOCK, a data cell within 24 symbols, every
                                symbol at least 45 dB
top_auto_slip_guard_cp,         No LOCK_LOST with the phase bound of the lock checker on,
top_auto_slip_useful            every symbol after sent symbol 22 at least 45 dB
top_auto_slip_held_late,        No LOCK_LOST with the phase bound of the lock checker on,
top_auto_slip_held_early,       sent symbols 21 to 23 and every symbol at least 45 dB
top_auto_slip_held_late_w185929
top_auto_input_stop             No assertion after the input stops, every symbol at least
                                45 dB
top_auto_walk_m20, _frame40,    LOCK, no LOCK_LOST, a data cell with a nonzero weight within 24
top_auto_offset_echo_2d         symbols, every symbol at least 45 dB
top_auto_awgn35_w205195,        LOCK, no LOCK_LOST, a data cell with a nonzero weight within 24
top_auto_awgn35_w457822,        symbols, MER within 0.5 dB of the float receiver on the same
top_auto_awgn35_w93456          sent symbols
=============================== =================================================================

"Every symbol" means each output data symbol with a nonzero weight, measured on its own
from the first that leaves (``--every-symbol-mer-min``). The soft and hard reset tests hold
their last run to it, and the slip tests the symbols after the slipped one.

Every automatic test whose case adds noise (``snr_db`` in the channel of ``meta.json``) also
checks the weights by the rule of the manual tests. From the third output data symbol of the
last run on, the median weight of each symbol must lie within 10 dB of its MER, with the MER
capped at 63.75 dB. Symbols left out of the MER are left out here as well.
``top_auto_clean_gi64``, ``top_auto_release_hold`` and ``top_auto_overrun_data`` read
COUNT_PREAMBLE at the end of the test and compare it with the number of preambles in the
model's release list (``release_kinds``), which holds drained symbols only. In
``top_auto_release_hold`` the one preamble is held back before the release point, so the
count must stay 0.

Cases at the register reset values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of ``cases_reset.py`` (``reset_*``) leave every register at its reset value except
CTRL, WINDOW_START, KMIN and KMAX, and in manual mode MAN_TIMING (62, a lead-in of 2) and,
where the case names an offset, MAN_NCO. A wrong reset value in the design therefore shows
in the test. The model takes the other fields from the reset values of
``include/cpd_regs.h``. The stimulus sits at the usual level, 3 dB below the level at which
the preset gain meets the reset AGC target, so in manual mode the AGC gears run and symbols 0
and 1 are dropped. "Every data symbol" in the table below means every data symbol from
symbol 2 on for those cases. A ``final_regs.txt`` in the case folder is played
after the stream. It reads ``FE_AGC_STAT.AGC_GEARED`` against the model's flag, which is set
in a manual run whose gears start and clear in automatic mode. A sweep folder holds one automatic case a subfolder and ``runs.txt``, which
names them in the order that ``+test=sweep`` acquires them, each from a hard reset.

The tests are listed in the following table with what they require besides bit-exact cells.
``check_symbols.py`` judges the MER of every required data symbol.

=============================== =================================================================
Test                            Case and requirement
=============================== =================================================================
top_reset_guard_sweep           Ten clean GI 1/128 acquisitions at WINDOW_START 535171, offsets
                                of -2.38 to 3.19 carriers, whole-sample delays, four of them
                                ending symbol 0 on the first summed samples. Each run must read
                                GUARD_FOUND and GI128 in TS_STAT, raise GUARD and LOCK without
                                TIMEOUT or LOCK_LOST, give its first valid cell within 24
                                symbols and reach 45 dB
top_reset_guard_phase           The same with six sub-sample delays
top_reset_dc_cp96               Manual, 32 data symbols, centre carrier 6912 (continual pilot
                                96, a multiple of 64 and of 48). Every data symbol at 45 dB
top_reset_dc_sp                 The same at centre carrier 7104, a scattered pilot every fourth
                                symbol
top_reset_dc_cp96_offset        The signal 3 carriers high and MAN_NCO removing it, so that
                                carrier 6912 sits at tuner 0 Hz (centre 6915)
top_reset_dc_input              96 data symbols with an input DC of (+2, -1) LSBs in a window
                                that is not held. Every symbol at 45 dB, and FE_DC_STAT at the
                                end equal to the model's estimate
top_reset_vote_neighbours       Manual, P and seven data symbols. Both data cells beside 17 of
                                the 30 continual pilots of the second data symbol are the
                                4096-QAM points (+-47, +-47). Every data symbol leaves as one,
                                at 45 dB
top_reset_spoiled_cps, _2d      Automatic, two data symbols, a preamble and 40 data symbols,
                                frequency-only and two-dimensional. The continual pilots of
                                data symbol 22 (sent symbol 25) carry 4096-QAM cells. That
                                symbol may be lost or leave as a preamble, and every other
                                data symbol from the first one out leaves at 45 dB
=============================== =================================================================

Front-end cases
~~~~~~~~~~~~~~~

The cases of ``cases_fe.py`` cover the DC hold with its reports and the AGC gears. The DC
cases run in manual mode, apart from one automatic case, with FE_CTRL 0x000CCC28, which
leaves the DC loop as after reset and the IQ and AGC loops at their presets, and FE_DC at 0.
Each of them plays a ``final_regs.txt`` that reads FE_DC_STAT after the stream against the
model's estimate and ``FE_AGC_STAT.AGC_GEARED`` against the model's flag. Every case with
tuner DC and at least 28 data symbols also holds FE_DC_STAT within 2 front-end LSBs per part
of 8 times the tuner DC, in both modes and at every offset, and so do the automatic cases,
whose estimate comes from that bound alone. The cases of ``cases_held.py`` leave FE_CTRL
and FE_DC at their reset values, and the manual ones without notches are written as the
register reset cases above. The check of every data symbol counts all cells, and a second
check counts the cells of nonzero weight only. Where the held carrier carries data cells, that
second check also holds the cell on it in every data symbol where its weight is nonzero to
the same MER, taken against the mean power of the symbol's sent cells, and its weight to the
model's. The
AGC cases leave every register at its reset value except CTRL, WINDOW_START, KMIN and KMAX,
and in manual mode MAN_TIMING (62) and MAN_NCO. Their complex input RMS is given in input
LSBs (512 meets the target at the preset gain). A manual case at these levels drops symbols
0 and 1, so its first data cell leaves with symbol 2. Its meta.json gives the per-symbol
errors of the floating-point receiver on the same samples (``float_symbol_error``), which
``check_cells.py --mer-vs-float`` reads. The tests are listed in the following table with
what they require besides bit-exact cells.

=============================== =================================================================
Test                            Case and requirement
=============================== =================================================================
top_dc_pilot_q2 to _q30         Manual, GI 1/64, MAN_TIMING 62, 28 data symbols, WINDOW_START
                                3408 q + 96 - 1704 for q = 2, 6, ..., 30, so that the centre
                                carrier is continual pilot 96 on a multiple of 64. Tuner DC of
                                (6, -2) and (3, -6) LSBs in turn. Every data symbol at 45 dB
top_dc_half_carrier_up, _down   Manual, GI 1/128, MAN_TIMING 31, 28 data symbols, no tuner DC.
                                WINDOW_START 99864 with the signal +0.5 carrier and MAN_NCO
                                1024, and WINDOW_START 100631 with -0.5 carrier and MAN_NCO
                                -1024. Every data symbol at 45 dB
top_dc_half_carrier_dc_up,      The windows and offsets of top_dc_half_carrier_up and _down
_down                           with 40 data symbols and tuner DC of (6, -2) and (3, -6) LSBs.
                                Every data symbol from symbol 8 on at 45 dB
top_dc_quarter_carrier_dc_up,   Manual, GI 1/64, 40 data symbols, WINDOW_START 8616 with the
_down                           signal +0.25 carrier and MAN_NCO 512, and WINDOW_START 15432
                                with -0.25 carrier and MAN_NCO -512, so that continual pilot 96
                                lies a quarter carrier from 0 Hz and returns in every symbol.
                                Tuner DC of (6, -2) and (3, -6) LSBs. Every data symbol from
                                symbol 8 on at 45 dB
top_dc_pilot_echo               The case of top_dc_pilot_q2 with an echo of -10 dB at 5
                                samples and 60 degrees. Every data symbol at 45 dB
top_dc_pilot_fourth             Manual, GI 1/64, 28 data symbols, WINDOW_START 3384, so that
                                the centre carrier is continual pilot 5088 on the grid, whose
                                phase returns every fourth symbol only. Tuner DC of (6, -2)
                                LSBs. Every data symbol at 45 dB
top_dc_sp_hold                  Manual, GI 1/64, 28 data symbols, WINDOW_START 5400, so that
                                the centre carrier 7104 is a scattered pilot every fourth
                                symbol and a data cell in between. Tuner DC of (6, -2) LSBs.
                                Every data symbol at 45 dB
top_dc_sp_hold_erased           The same case. The weight of carrier 7104 in every data symbol
                                equal to the model's, and every data symbol at 45 dB over its
                                cells of nonzero weight
top_dc_pilot_auto               Automatic at the register reset values, two data symbols, a
                                preamble and 40 data symbols, WINDOW_START that of
                                top_dc_pilot_q2 plus 3 with the signal 3 carriers high, which
                                puts continual pilot 96 at tuner 0 Hz, and 400 carriers of
                                signal past each window end. Tuner DC of (4, 1) LSBs, which the
                                outlier rule does not catch. GUARD and LOCK without TIMEOUT or
                                LOCK_LOST, the first valid cell within 24 symbols and every
                                symbol at 45 dB
top_dc_restart_auto, _2d        The case of top_dc_pilot_auto with 60 data symbols after the
                                preamble, in frequency-only and in two-dimensional mode. The
                                offset steps by 0.05 carrier at framed symbol 24, which breaks
                                the frequency lock while DC ratios wait, and the block restarts
                                and locks again with the pilot still held. LOCK after the
                                LOCK_LOST, no TIMEOUT, the first valid cell within 24 symbols
                                and every symbol at 45 dB but sent symbols 24 to 27 (21 to 27
                                in two-dimensional mode), which the step spoils. No ratio of the
                                old run may apply in the new one, which the bit-exact cells show
top_dc_pilot_2d                 The case of top_dc_pilot_q2 in two-dimensional mode. Every
                                data symbol at 45 dB
top_dc_half_carrier_dc_2d       The case of top_dc_half_carrier_dc_up in two-dimensional mode.
                                Every data symbol from symbol 12 on at 45 dB
top_dc_held_notch_first         The case of top_dc_pilot_q2 with a notch from 6712 to 6899, so
                                that the held pilot 6912 opens the segment above it. Every data
                                symbol at 45 dB
top_dc_held_notch_edge          The same with the notch ending at 6911, so that the held carrier
                                is the segment's edge pilot. Every data symbol at 45 dB
top_dc_held_notch_first_2d      The case of top_dc_held_notch_first in two-dimensional mode.
                                Every data symbol at 45 dB
top_dc_held_notch_edge_2d       The case of top_dc_held_notch_edge in two-dimensional mode.
                                Every data symbol at 45 dB
top_dc_held_notch_edge_gi128    The case of top_dc_held_notch_edge at GI 1/128. Every data
                                symbol at 45 dB
top_dc_pilot_2d_preamble4       The case of top_dc_pilot_2d with nine data symbols, a preamble
                                of four symbols and 15 data symbols. Every data symbol at 45 dB
top_dc_pilot_2d_preamble13      The same with a preamble of 13 symbols and eight data symbols
                                after it, so that symbol 8, which carries the held pilot, is
                                emitted on the arrival of symbol 24 with no idle input before.
                                Every data symbol at 45 dB
top_dc_pilot_auto_2d_restart    The case of top_dc_pilot_auto in two-dimensional mode with 52
                                data symbols after the preamble and a gap of three symbols with
                                noise 40 dB below a cell from 30% into sent symbol 30. GUARD,
                                LOCK, LOCK_LOST and LOCK again without TIMEOUT, the first valid
                                cell within 24 symbols and every symbol at 45 dB
top_dc_hold_toggle_auto         Automatic at the register reset values, two data symbols, a
                                preamble and 36 data symbols, WINDOW_START 27576 with the signal
                                0.431 carrier low, so that the carrier loop's word holds
                                continual pilot 29280 at -883 and not at -882. GUARD and LOCK
                                without TIMEOUT or LOCK_LOST, the first valid cell within 24
                                symbols and every symbol at 45 dB
top_dc_hold_toggle_auto_2d      The same in two-dimensional mode at WINDOW_START 312, which
                                puts continual pilot 2016 on the window centre, with the
                                signal ending at the window borders. GUARD and LOCK without
                                TIMEOUT or LOCK_LOST, the first valid cell within 24 symbols
                                and every symbol at 45 dB
top_dc_hold_toggle_auto_2d_wide The same with the signal from carrier 0 to 400 carriers past
                                the upper window border, and the same checks. In
                                top_dc_hold_toggle_auto_2d_frames the case has frames of nine
                                data symbols instead, so that the last symbols of every frame
                                leave as flushed symbols on the arrivals of the next one
top_dc_hold_toggle_auto_2d_stop The case of top_dc_hold_toggle_auto_2d with the input cut after
                                the window of the last sent symbol, so that the idle flush
                                emits it without hold terms. The same checks
top_dc_hold_toggle_edge_auto_2d The case of top_dc_hold_toggle_auto_2d with the signal 0.99976
                                carrier low, so that the word moves between -2048, which gives
                                no carrier to the estimator, and -2047, which gives continual
                                pilot 2016 at -2047/2048 carrier. Symbols with and without a
                                held carrier alternate in runs of four or five, each with the
                                terms of its own window. The same checks
top_reset_dc_offgrid_gi128      Manual, GI 1/128, 32 data symbols, centre carrier 15492
                                (384·40 + 132), which is held for its step at Ng = 32 and lies
                                off the Dx grid. Tuner DC of (6, -2) LSBs. Every data symbol at
                                45 dB
top_reset_dc_sp32_gi64          The same window at GI 1/64, where the held carrier is a
                                scattered pilot in symbols with l mod 4 = 3 whose step does not
                                return. Tuner DC of (3, -6) LSBs. Every data symbol at 45 dB
top_reset_dc_notch_above_gi64   The window of top_dc_pilot_q2 with a notch from 6913 to 7100,
                                so that the held pilot is the edge pilot below it. Every data
                                symbol at 45 dB
top_reset_dc_notch_framed\_     Two-dimensional, GI 1/128, notches from 6712 to 6899 and from
_2d_gi128                       6925 to 7112, so that the held pilot 6912 is the only grid pilot
                                of its segment. Every data symbol at 45 dB
top_reset_dc_half_up_2d_gi64,   Two-dimensional, GI 1/64, 40 data symbols, WINDOW_START 24888
_half_down_2d_gi64              with the signal +0.5 and -0.5 carrier and MAN_NCO 1024 and -1024,
                                which hold continual pilot 26592 half a carrier from 0 Hz. Every
                                data symbol at 45 dB
top_reset_dc_half_down_2d\_     The window and offset of top_dc_half_carrier_down in
gi128                           two-dimensional mode, 40 data symbols. Every data symbol at 45 dB
top_reset_dc_hold_start_auto    Automatic, two data symbols, a preamble and 44 data symbols, the
                                window of top_dc_pilot_auto with the signal 3.066 carriers high
                                and drifting down by 0.0002 carrier a symbol from framed symbol
                                12, so that the hold of continual pilot 96 starts in the run.
                                Tuner DC of (1, -1) LSBs. GUARD and LOCK without TIMEOUT or
                                LOCK_LOST, the first valid cell within 24 symbols and every
                                symbol at 45 dB
top_reset_dc_frames6_gi64,      Manual, GI 1/64, WINDOW_START 5256 at MAN_NCO 0, which holds
_frames6_2d_gi64                carrier 6960, a scattered pilot in symbols with l mod 4 = 0.
                                Tuner DC of (6, -2) LSBs, two data symbols with l = 4 and 5, then
                                four frames of a one-symbol preamble and six data symbols, in
                                frequency-only and two-dimensional mode. FE_DC_STAT against the
                                model only (26 data symbols), every data symbol at 45 dB, and
                                the cell of 6960 as above
top_reset_dc_far_ppm_auto       Automatic, 100 ppm, the signal 50 carriers high and WINDOW_START
                                5306, so that the carrier loop's word holds 6960 at bin -50.
                                Tuner DC of (8, 8) LSBs at an input RMS of 512 LSBs, two data
                                symbols, a preamble and 44 data symbols. GUARD and LOCK without
                                TIMEOUT or LOCK_LOST, the first valid cell within 24 symbols,
                                every symbol at 45 dB and the cell of 6960 as above
top_reset_agc_rms256, _rms362   Automatic, 4096-QAM, frames of 12 data symbols, a few carriers
                                off, input RMS 256 and 362 LSBs. GUARD and LOCK without
                                TIMEOUT or LOCK_LOST, the first valid cell within 24 symbols
                                and every symbol at 45 dB
top_reset_agc_rms724, _rms1024  The same at 724 and 1024 LSBs, where the 12-bit input clips.
                                MER no more than 0.5 dB below the float receiver's on the same
                                sent symbols in place of the 45 dB
top_reset_agc_manual_rms256,    Manual, the same levels, frames and offsets, 20 data symbols.
_rms362                         The first valid cell within 24 symbols and every data symbol
                                after the dropped two at 45 dB
top_reset_agc_manual_rms724,    The same at 724 and 1024 LSBs. MER no more than 0.5 dB below
_rms1024                        that of the delay-fit float receiver on the same symbols in
                                place of the 45 dB
top_reset_agc_manual\_          Manual at 256 LSBs in two-dimensional mode, a preamble and 15
2d_preamble                     data symbols. The first valid cell within 24 symbols and every
                                data symbol after the dropped two at 45 dB
top_reset_agc_restart_rms256    Automatic at 256 LSBs, 46 data symbols, -3.6 carriers, a gap of
                                three symbols with noise 40 dB below a cell from 30% into sent
                                symbol 20. LOCK, LOCK_LOST and LOCK again without TIMEOUT,
                                the first valid cell within 24 symbols and every symbol at 45 dB
=============================== =================================================================

Tuner DC on carriers that are not held
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of ``cases_dc.py`` put a tuner DC on a window where no carrier near 0 Hz is given
to the estimator. They are written as the register reset cases, with FE_CTRL 0x000CCC28 as
well, so the DC loop runs as after reset while the IQ and AGC loops hold their presets and
no symbol is dropped. The complex input RMS is 512 LSBs, and every manual case has 28 data
symbols, with MAN_TIMING 62 at GI 1/64 and 31 at GI 1/128. The automatic cases have two data
symbols, a preamble and 44 data symbols at every register reset value. Every test compares
the cells and FE_DC_STAT with the model and holds every data symbol from the first one out
to 45 dB over its cells of nonzero weight. The tests are listed in the following table with
what they require besides that.

=============================== =================================================================
Test                            Case and requirement
=============================== =================================================================
top_reset_dc_data_322513_gi64,  Manual, GI 1/64, MAN_NCO 0, centre carriers 322513, 14949,
_14949_gi64, _319463_gi64,      319463 and 643543, each a data cell in every symbol, tuner DC of
_643543_gi64                    (4, -4), (8, -2), (6, -6) and (5, -4) LSBs. FE_DC_STAT within 2
                                front-end LSBs per part of 8 times the tuner DC, and the valid
                                cell of the centre carrier at 45 dB in every data symbol,
                                taken against the mean power of the symbol's sent cells
top_reset_dc_mod24_40572_gi128, Manual, GI 1/128, MAN_NCO 0, centre carriers 384·105 + 252 and
_558852_gi128                   384·1455 + 132, 12 modulo 24, tuner DC of (5, -4) and (5, -6)
                                LSBs. The same requirements
top_reset_dc_quarter_up_gi64,   Manual, frequency-only, the signal +0.25 carrier at GI 1/64,
_half_down_gi64,                -0.5 at GI 1/64, -0.25 at GI 1/128 and +0.5 at GI 1/128, with
_quarter_down_gi128,            MAN_NCO removing it and neither carrier beside 0 Hz on the grid.
_half_up_gi128                  Tuner DC of (8, -8), (-8, 5), (7, -2) and (5, -6) LSBs
top_reset_dc_centre_2d_gi64,    Manual two-dimensional mode, a data cell at 0 Hz at GI 1/64
_quarter_up_2d_gi128            with tuner DC of (8, -2) LSBs, and the signal +0.25 carrier at
                                GI 1/128 with (6, -6) LSBs
top_reset_dc_centre_auto,       Automatic, frequency-only with the signal on the window and a
_half_auto_2d                   data cell at 0 Hz, tuner DC of (8, -8) LSBs, and
                                two-dimensional with the signal 2.5 carriers high, (-6, 8)
                                LSBs. GUARD and LOCK without TIMEOUT or LOCK_LOST and the
                                first valid cell within 24 symbols
top_reset_dc_near_half_clean    Manual, frequency-only, GI 1/64, 40 data symbols, centre carrier
_gi64, _near_half_gi64          210005, the signal +0.5 carrier with MAN_NCO 1024, no noise,
                                without tuner DC and with (8, -8) LSBs. The valid data cells
                                within 64 carriers of tuner 0 Hz at 45 dB in every data symbol,
                                taken against the mean power of the symbol's sent cells
top_reset_dc_near_quarter       The same in two-dimensional mode at centre carrier 260003 and
_clean_2d_gi64,                 +0.25 carrier (MAN_NCO 512)
_near_quarter_2d_gi64
top_reset_dc_toggle_auto        The case of top_dc_hold_toggle_auto at 512 LSBs with tuner DC
                                of (8, -8) LSBs, so that the hold of continual pilot 29280 turns
                                on and off. No FE_DC_STAT read. GUARD and LOCK without TIMEOUT
                                or LOCK_LOST, the first valid cell within 24 symbols and every
                                output data symbol at 45 dB
=============================== =================================================================

Self-test
---------

``python3 dv/model/selftest.py`` runs in 5 s to 15 s and exits nonzero on any failed check.
It checks the listed starts and the periods of both sequences, r_k against a scalar
implementation written straight from (21.47), the restart at each KL1, the reference table
across a KL1 border, the continual pilots of table 21.63, the scattered-pilot combs of
(21.48), every class of a window with overlapping notches and S0 against a scalar
classifier, the S0 word packing, the tuner filter, the stimulus file format, preamble
detection, both floating-point receivers, and the bit-true NCO, rotator, equalizer, FFT,
time synchronizer and chain. It also checks the FFT on full-scale DC (exact) and on the
input that drives its stage outputs to the limit, the span-end predictor table against its
description, the comb check on a clean signal, its correction of a wrong l in automatic
mode and its absence in manual mode, its indifference to a tone, the CPE arctangent,
angle table and outlier rule, the framed CPE and slope of a window one sample late, the
screen of a manual pass and the manual CPE of a window 4.3 samples early.
The AGC is compared bit for bit with a scalar loop written from the front-end section on a
constant-envelope input from 18 dB below to 6 dB above the target, and the manual gear
decision, the freeze and the automatic gears are checked with it.
On an automatic run at 20 ppm it checks the outcome of every symbol with ``TIMEOUT_B.HOLD``
0 and 2, and that the hold changes neither the events nor any l or lock flag.
The figures it prints are given in the following table.

========================================== ===========
Figure                                     Value
========================================== ===========
Float clean MER, GI 1/64, wideband         58.8 dB
Float clean MER, GI 1/64, window only      58.7 dB
Float clean MER, GI 1/128, wideband        59.0 dB
Float clean MER, GI 1/128, window only     58.8 dB
Float clean MER, 6 MHz, GI 1/64            58.7 dB
Design float clean MER, GI 1/64, wideband  57.5 dB
Design float clean MER, GI 1/128, wideband 58.4 dB
Bit-true clean MER, GI 1/64, back-off 0    50.3 dB
Bit-true FFT SQNR, random, sigma 7500      80.6 dB
Bit-true FFT SQNR, random, sigma 125       81.7 dB
Bit-true FFT SQNR, random, sigma 5         81.5 dB
Bit-true equalizer error against quotient  -72.8 dB
========================================== ===========
