# Coping-Demod

Coping-Demod is a DVB-C2 OFDM inner receiver for one 8 MHz tuning window, written in
SystemVerilog for IHP SG13G2 at 73.143 MHz. It takes 12-bit complex samples at 128/7 MS/s and
delivers equalized data cells with an 8-bit channel-state weight on an AXI4-Stream master, with
APB4 registers and one interrupt. Preamble symbols leave as raw FFT cells for an L1 decoder.
It acquires on its own (guard, timing, fractional and integer carrier offset, frame phase) or
runs at register values in manual mode, and it measures MER per carrier group, the echo
profile and ingress for the analyzer that carries it.

```
 in_valid/in_i/in_q                                                              m_axis_*
   |                                                                                ^
 [2 front end] -> [3 time sync] -> [4 FFT] -> [8 estimator] -> [9 equalizer] -> [11 formatter]
  DC, IQ, AGC,     correlator,      radix-4    symbol buffer,   reciprocal,      elastic buffer,
  NCO, Farrow      framing, slips   3 buffers  time and freq.   weights          output register
                                               interpolation,
                                               noise per group
      ^  ^                           | ^  ^        |                 |
      |  |                           v |  |        +-- grid --> [4 CIR slot] --> [10 measurement]
      |  +---- Farrow step ---- [7 loops] [6 acquisition] <- [5 pilot gen]        MER, echo, ingress,
      +------- NCO word ------- CPE, carrier  probe pass,      S0 table           lock detectors
                                and clock    integer offset,
                                loops        l mod Dy, drop
 APB4, irq <-> [1 registers and sequencer]
```

## Features

The following table lists the units and what this release contains.

| Unit | In this release | Not yet |
|---|---|---|
| 1 Registers and sequencer | Full register map, S0 table, datapath reset, manual mode, automatic walk from AGC to LOCKED with state timeouts, sample-defined restarts, release point at the FILL entry plus `TIMEOUT_B.HOLD`, interrupt | |
| 2 Front end | Input-rate check, DC, IQ and AGC loops, DC hold where the carrier at tuner 0 Hz can carry a returning pilot, 24-bit NCO, cubic Farrow, corrections and restart at sample-defined points, shared multipliers | |
| 3 Time synchronizer | Guard correlator (Ng 32 and 64), guard detection, timing, fractional CFO, sample-defined framing start with a back-off into the guard, slips, per-symbol ratio and peak offset | |
| 4 FFT engine | Radix-4 DIF, one butterfly per clock, block floating point, three buffers, probe, drain, drop, overrun rule, 1024-point CIR slot | |
| 5 Pilot generator | r_k table, cell classes, two class streams, S0 reads, CP list | |
| 6 Acquisition | Probe pass, preamble vote, integer offset search over plus or minus 50 carriers, l mod Dy after gaps, release with descriptor, drop of symbols framed before the release point or with a correlation ratio below the guard threshold | |
| 7 Tracking loops | CPE per symbol on pilots referred to the window of the last slope update, with the ramp of its own slope removed in automatic mode, second-order carrier loop with one start per timing reference, clock loop that keeps the timing it finds as its zero, coarse walk of up to eight samples, fast first rate update and settling update, slips, and a jump path that takes a timing step out with Farrow position steps over two updates | A position step is not carried to the estimator (see known issues) |
| 8 Channel estimator | Frequency-only and two-dimensional modes: symbol buffer of three data symbols, pilot history, linear time interpolation over Dy = 4, polyphase frequency interpolation on the Dx or Dx·Dy grid, preamble bypass, whole-symbol merge, timeline closing at a break with two pilot-history banks, flush with counter; input derotation with the framer's back-off in automatic mode; segment ends, short segments, pilot outlier replacement interpolated from both sides, noise per group of 48 carriers with span-end residuals left out, group states scaled down when the average falls and grid residuals limited by a CP reference, filter class from the measured delay spread (two-dimensional mode), grid export to the CIR slot | Measured filter class in frequency-only mode |
| 9 Equalizer | Reciprocal, zero-forcing cell, weight | |
| 10 Measurement | MER per carrier group (1 to 64 carriers), ingress flags on data and pilot carriers, echo profile, strongest echoes and delay spread from the CIR, timing, frequency and frame lock detectors | |
| 11 Cell formatter | Cell selection, tags, elastic buffer, AXI4-Stream output register | |

The specification is `doc/interface.rst` (ports, cell stream, resets, registers, automatic
acquisition and the bit-true datapath). The C register header is `include/cpd_regs.h`.

## Use

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with NumPy,
SciPy and docutils, and the OpenROAD flow for synthesis.

| Command | What it does |
|---|---|
| `make ci` | The CI run: lint, elab, test, coverage, mutants and formal |
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build |
| `make elab` | Yosys elaboration with checks for latches, loops and undriven or multiply driven nets |
| `make test` | Documents, model self-test, case generation, unit tests and top-level tests |
| `make cases` | The reference model writes the top-level cases into `dv/tests/cases` |
| `make coverage` | Line, branch and test-plan coverage of the simulations that `make test` ran |
| `make mutants` | One-line RTL faults from `dv/mutants.tsv`, each run on a copy |
| `make formal` | SymbiYosys proofs of ordering, ownership and loss (`doc/formal.rst`) |
| `make synth` | Synthesis and timing in the OpenROAD flow (outside CI) |
| `make gate` | The `read_slang` netlist of `cpd_top` against the RTL on `top_clean_gi64`, and replayed from X in Icarus (outside CI) |

A single test runs with `python3 dv/run_tests.py <name regex>` after `make cases`. Tests
listed in `dv/known_issues.list` run and are reported but do not fail the run.

## Measured results

The figures below were printed by `make test` on the committed design, unless the last
column names another target. Manual-mode cases run at known timing and offset, automatic
cases acquire on their own. Every top-level case is compared with the bit-true reference
model cell by cell, and with the transmitted cells for MER. A valid data cell is one that leaves with
a nonzero weight, and the clean-signal MER target holds for every valid data cell from the
first emitted data symbol.

| Figure | Value | Target | Test |
|---|---|---|---|
| Clean MER, manual, GI 1/64 / 1/128 | 55.1 / 55.8 dB | at least 45 dB | `top_clean_gi64`, `top_clean_gi128` |
| Clean MER, manual, 6 MHz | 55.7 dB | at least 45 dB | `top_clean_6mhz` |
| Clean MER, two-dimensional, GI 1/64 / 1/128 / 6 MHz | 53.5 / 52.8 / 53.8 dB | at least 45 dB | `top_est2d_clean_*` |
| Frame boundaries, two-dimensional, one and three preambles | order, counts and flush count as the model, no overrun | | `top_est2d_frame_*` |
| Outer 300 carriers, GI 1/128, -10 dB echo at 90% of the guard | 38.1 dB two-dimensional, 22.7 dB frequency-only | | `top_est2d_outer_echo_gi128`, `top_fo_outer_echo_gi128` |
| Clean MER, automatic, offsets -50 / 0 / +50 carriers | 54.3 / 54.3 / 54.0 dB | at least 45 dB | `top_auto_int_m50`, `top_auto_int_p0`, `top_auto_int_p50` |
| Clean MER, automatic, half a carrier | 54.2 dB | at least 45 dB | `top_auto_half_carrier` |
| Clean MER, automatic, 6 MHz with ready low 80% | 51.4 dB | at least 45 dB | `top_auto_clean_6mhz_ready20` |
| Clean MER, automatic, four adjacent windows | 51.3 / 51.6 / 52.9 / 52.1 dB | at least 45 dB | `top_auto_window_0` to `_3` |
| Clean MER, automatic, 20 ppm and 3.3 carriers, also after a soft or hard reset in acquisition and in tracking | 46.4 dB | at least 45 dB | `top_auto_clean_gi64`, `top_auto_*_reset_*` |
| 35 dB AWGN, 50 carriers, 100 ppm, -10 dB echo, automatic, GI 1/64 / 1/128 / 6 MHz | LOCK, 29.4 / 17.9 / 30.1 dB against the float model's 33.6 / 33.6 / 33.9 dB | within 0.5 dB of the float model | `top_auto_awgn35_*` |
| 35 dB case with offsets set in the manual registers | 32.65 dB (model 32.66 dB) | | `top_awgn35_offsets_echo` |
| 35 dB case with a -10 dB echo, two-dimensional, manual | 33.90 dB (float model 34.03 dB) | | `top_est2d_awgn35_echo` |
| First data cell after reset release, automatic, clean | 13.2 to 13.9 symbols frequency-only, 16.2 to 16.9 two-dimensional | within 24 symbols | `top_auto_*`, `top_est2d_auto_*` |
| First valid data cell, automatic, 100 ppm, 50 carriers, preamble in the fill | 23.95 symbols (first cell 22.92), LOCK, 48.3 dB | within 24 symbols | `top_auto_first_cell` |
| Offsets of plus or minus 51 carriers, noise alone | TIMEOUT, no LOCK | no false lock | `top_auto_int_m51`, `_p51`, `top_auto_noise_only` |
| Input sample skipped or repeated in a scattered-pilot symbol, automatic | 52.9 / 52.7 dB, the symbols either side 54.3 and 54.8 / 53.3 and 54.8 dB | within the clean bound | `top_auto_slip_drop`, `top_auto_slip_repeat` |
| Signal one sample later while locked, timing jump of 1500 samples | 53.3 dB without LOCK_LOST / LOCK_LOST, relock and 55.0 dB | | `top_auto_jump_small`, `top_auto_timing_jump` |
| Release point with `TIMEOUT_B.HOLD` 2, two symbols lost to the ratio | first released symbol and drops as the model | | `top_auto_release_hold`, `top_auto_short_gap` |
| Overrun dropping a preamble, a data symbol | later cells bit-exact | | `top_auto_overrun_*`, `top_est2d_auto_overrun` |
| Ready low on 80% of cycles | no loss, bit-exact | no lost sample | `top_ready20`, `top_auto_clean_6mhz_ready20` |
| Weight against MER, median per symbol | within 0.5 to 9.7 dB in the passing tests | 10 dB (test tolerance) | `top_weights_*`, `top_clean_*`, `top_est2d_*`, automatic tests with noise |
| Notches, several and close together | 52.3 to 55.7 dB, data cells per symbol as the model | | `top_notch_*` |
| Ingress tone on CP 96 | 55.3 dB, only its carrier flagged, other groups' MER within 0.10 dB and median weights within 0.50 dB of the same case without the tone | 0.5 dB and 1 dB | `top_ingress_cp96`, `top_meas_ingress_cp96` |
| Echo profile, strongest echo | 20.00 samples, -6.18 dB, as the model | | `top_meas_echo20` |
| MER words against a floating-point average | 0.061 / 0.028 / 0.021 dB at 1 / 8 / 64 carriers a group | 0.1 dB (specification) | `top_meas_mer_group*` |
| FFT SQNR against NumPy, worst case (tone between bins) | 68.9 dB | at least 60 dB | `fft_tone` |
| CIR SQNR against NumPy's inverse FFT | 73.0 dB | at least 60 dB | `fftu_cir` |
| FFT transform, last sample to done | 6,201 clocks | 6,144 plus pipeline | `fftu_basic` |
| Farrow interpolation error over the span, 8 / 6 MHz | -64.4 / -69.1 dB | at most -55 dB | `fe_farrow_8m`, `fe_farrow_6m` |
| NCO spurs | -99.2 dBc | at most -80 dBc | `fe_nco_spur` |
| Reciprocal error | -76.9 dB | at most -65 dB | `eq_random` |
| Frequency interpolation error, flat channel | -62.7 dB | at most -52 dB | `est_flat_gi64` |
| Line and branch coverage of `rtl/` | 97.8% / 97.7% | at least 90% | `make coverage` |
| Test-plan cover points | 27 of 28 hit, 1 excluded with its reason | every point | `make coverage` |
| Mutants | 32 rows (30 drawn across units 1 to 9 and 11, 2 of unit 10), 29 run and killed, 2 proved equivalent by eqy, 1 waived | 30 rows, at most 2 waived | `make mutants` |
| Formal proofs | 7 of 7 | | `make formal` |

Not measured in this revision: `make pnr` and the gate-level run from X. `make synth` runs
outside CI, and `doc/synthesis.rst` gives what it showed and on which revision.

## Known issues

Every item below is a failing test, a missed target or a feature not yet built. The failing
tests are listed with their reasons in `dv/known_issues.list`.

| Item | Reason |
|---|---|
| 35 dB target with 100 ppm, automatic (`top_auto_awgn35_*`) | Missed. The block locks and gives its first cell within 24 symbols, bit-exact with the model, but reaches 29.4 / 17.9 / 30.1 dB (GI 1/64, GI 1/128, 6 MHz) against the float model's 33.6 / 33.6 / 33.9 dB. With the loops settled at 100 ppm a noise-free case reaches only 33 to 34 dB, against 43 dB at 0 ppm, and the cause is not found. At GI 1/128 the symbols also follow l mod 4, which points at the frequency-only estimator with the echo near the top of the class-0 band |
| Static sub-sample offset after a restart (`top_auto_signal_gap`, `top_est2d_auto_lock_loss`) | 34.0 and 25.0 dB against 35 dB, bit-exact with the model. The clock loop takes the half-sample offset of the restarted sample grid out through the rate, so the window drifts by 6 to 10 ppm after the relock. Taking the timing at the reference as zero is not built |
| Position steps in two-dimensional mode (`top_est2d_auto_slip`) | The jump path takes an input slip out with whole-sample slips and a fractional Farrow position step, but the step does not reach the window offset, so the time interpolation mixes pilots of two timings (sent symbols 15 and 17 at 10.2 and 5.4 dB). Carrying the step in the descriptor, or flushing at it, is not built |
| Filter class from late echoes | The CIR of the Dx·Dy grid wraps at 42.7 samples (GI 1/64), so an echo past the guard reads as an early path and class 3 is kept; the two-dimensional MER after a -6 dB echo at 80 or 100 samples stays at 23 or 13.5 dB (seen in the model) |
| MER word at high MER (`top_meas_notch_reversed`) | One word is 0.094 dB from the floating-point average against 0.05 dB at 54.8 dB, because the 4096-QAM decision points are rounded to 1/256 |
| Two-dimensional notches at GI 1/128 (`top_est2d_notch_gi128`) | 43.2 dB against 45 dB, bit-exact with the model. At this window position the 4-sample ramp of the manual window makes the continual pilots nearly cancel, so each symbol's CPE is off by up to 0.94 degree, and the time interpolation mixes pilots derotated by their neighbours' CPE. A CPE taken after removing the ramp gives 52.8 dB in the model and is not built |
| Weights after a channel change (`top_est2d_echo_midrun`, `top_fo_echo_step`, `est_noise_fall`) | Group states now follow a fall of the average, but on the symbol where an echo appears the two-dimensional residuals report the mixed channel 12 dB above its effect on the cells (13.3 dB gap), frequency-only cells read their group state as it stood at the symbol start (20.9 dB gap on a sudden echo), and frequency-only weights trail an 18 dB fall of the noise by up to 11.8 dB (10 dB allowed) |
| Noise estimate in two-dimensional mode (`est_core_noise`) | Passes at -1.50 dB against noise plus estimate error, at its limit of 1.5 dB: the smaller of the two leave-one-out residuals is taken, which reads low |
| Filter class in frequency-only mode | Chosen only by register (class 0 unless forced). The measured class is used in two-dimensional mode |
| Disabling the datapath in two-dimensional mode | The held symbols are discarded with every other symbol in flight, not flushed, because the datapath reset ends them at once |
| Timing and area | Not closed. `make synth` on the revision with two-dimensional estimation, before this revision's timing edits, gave slow-corner slack of -197.7 ns (estimator, the filter window's shift select), -9.8 ns (loops, CPE frame registers), -2.2 ns (front end, AGC), -1.3 ns (FFT CIR skip counter) and -0.3 ns (equalizer), and 25.7 mm2 with 47 macros (estimator 10.3 mm2). The shift select is now registered per tap, which gives -14.1 ns for the filter window module alone in a standalone run; the estimator's next path runs through the coefficient table. See `doc/synthesis.rst` |
| Front-end area | Shared multipliers cut the front end by about 24% in a generic Yosys count, short of the 0.8 mm2 aim. The Farrow resampler can be needed every 4 clocks and cannot be shared further |
| Manual mode and l | A wrong `MAN_LMOD` is held, not corrected, until the next preamble (`top_lmod_wrong_manual`) |
| Not run | `make pnr` (no target exists yet), the gate-level run from X, and `make synth` of this revision |
