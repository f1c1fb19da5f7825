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
``channel``       Echoes, carrier offset, AWGN, ingress tones, tuner filter, ADC
``stimulus``      Transmitter, channel and tuner chain for one case
``rx_float``      Floating-point receiver at known timing and offset
``bt_fe``         Bit-true front end
``bt_ts``         Bit-true time synchronizer status and manual framing
``bt_fft``        Bit-true FFT engine
``bt_pilot``      Bit-true class streams, reference table and CP list
``bt_acq``        Bit-true preamble vote, comb check and descriptor
``bt_loop``       Bit-true common phase error
``bt_est``        Bit-true frequency-only channel estimator
``bt_eq``         Bit-true equalizer
``bt_fmt``        Bit-true cell formatter
``bt_chain``      Bit-true chain from input samples to output beats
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
=============== ============================== ==============================================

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
Front end        Complete for a constant word and step: DC, IQ and AGC loops,
                 NCO, Farrow. Boundary loads are not modelled
Time sync        Correlator, window peaks, guard decision, timing average and
                 status. Framing at manual timing only
FFT              Complete, with the block exponent
Pilot classes    Complete: class rule, margin pilot signs, reference table, CP list
Probe pass       Preamble vote, scattered-pilot comb check, l and flush. Window
                 offset is 0
Tracking loop    Common phase error complete. Carrier and clock loops open
Estimator        Frequency-only mode complete, with margins, span-end prediction
                 and exponent-aligned noise variance. Two-dimensional mode absent
Equalizer        Complete for data and preamble cells
Formatter        Complete
================ ==============================================================

The chain runs in manual mode with the carrier and clock loops open, so those loops, the
integer offset search, window slips and two-dimensional estimation are not modelled. The
release waits 32 clocks for the CPE as the top level is built, so every descriptor
carries the CPE of its own symbol, preambles included.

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
clean_gi64_backoff0         1       GI 1/64, back-off 0, no mixer phase step     53.5  52.5   50.9
clean_gi128_backoff0        1       GI 1/128, back-off 0, no mixer phase step    54.8  53.7   52.2
wide_signal_gi64            1       KMIN 700 below the window, KMAX 650 above    56.4  53.9   53.2
notch_s0_gi64               1       S0 loaded, RC enable, two notches with       55.1  54.3   53.3
                                    borders off the pilot combs, one on CP 2424
preamble_gi64               1       Preamble between data symbols, 1024-QAM      58.4  56.5   54.8
s0_unloaded_gi128           1       S0 never written, RC enable 0, signal        58.2  57.7   56.4
                                    inside the window, 256-QAM
awgn35_offsets_echo_gi64    2       35 dB, +50 carriers, +100 ppm, -10 dB echo   32.9  32.7   32.6
                                    at 57.6 samples, manual values set to match
half_carrier_gi64           2       +0.5 carrier, removed by the NCO word        58.5  56.6   55.1
ingress_cp96_gi64           2       Tone 10 dB above a data cell on CP 96        57.7  28.5   28.5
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

The first two data symbols after the datapath reset have no noise measurement yet, so every
cell of them leaves with weight 0. On the clean cases with the signal inside the window the
median weight of the later data symbols lies between 47 dB and 56 dB. In
``wide_signal_gi64`` it is 36 dB to 41 dB against a bit-true MER of 53 dB. The phase ramp of
the 4-sample back-off leaves the sum of that window's continual pilots only 1.6% coherent
(15% in ``clean_gi64_qam4096``), so the CPE moves by up to 1.3 milliturns between symbols
and the continual-pilot differences that feed the noise variance carry that phase error.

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
mode and its absence in manual mode, its indifference to a tone, and the CPE arctangent,
angle table and outlier rule. The figures it prints are given in the following table.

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
