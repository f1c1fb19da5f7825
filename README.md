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
| 1 Registers and sequencer | Full register map, S0 table, datapath reset, manual mode, automatic walk from AGC to LOCKED with state timeouts, sample-defined restarts, interrupt | |
| 2 Front end | Input-rate check, DC, IQ and AGC loops, 24-bit NCO, cubic Farrow, corrections and restart at sample-defined points, shared multipliers | |
| 3 Time synchronizer | Guard correlator (Ng 32 and 64), guard detection, timing, fractional CFO, sample-defined framing start with a back-off into the guard, slips, per-symbol ratio and peak offset | |
| 4 FFT engine | Radix-4 DIF, one butterfly per clock, block floating point, three buffers, probe, drain, drop, overrun rule, 1024-point CIR slot | |
| 5 Pilot generator | r_k table, cell classes, two class streams, S0 reads, CP list | |
| 6 Acquisition | Probe pass, preamble vote, integer offset search over plus or minus 50 carriers, l mod Dy after gaps, release with descriptor, drop of symbols framed before a correction | |
| 7 Tracking loops | CPE per symbol on pilots referred to the window of the last slope update (a slip moves no CPE), second-order carrier loop, clock loop with coarse timing walk, fast first rate update and slips | Telling a timing jump from a drift (see known issues) |
| 8 Channel estimator | Frequency-only and two-dimensional modes: symbol buffer of three data symbols, pilot history, linear time interpolation over Dy = 4, polyphase frequency interpolation on the Dx or Dx·Dy grid, preamble bypass, whole-symbol merge, flush with counter; segment ends, short segments, pilot outlier replacement, noise per group of 48 carriers, filter class from the measured delay spread (two-dimensional mode), grid export to the CIR slot | Measured filter class in frequency-only mode |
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

A single test runs with `python3 dv/run_tests.py <name regex>` after `make cases`. Tests
listed in `dv/known_issues.list` run and are reported but do not fail the run.

## Measured results

The figures below were printed by `make test` on the committed design, unless the last
column names another target. Manual-mode cases run at known timing and offset, automatic
cases acquire on their own. Every top-level case is compared with the bit-true reference
model cell by cell, and with the transmitted cells for MER.

| Figure | Value | Target | Test |
|---|---|---|---|
| Clean MER, manual, GI 1/64 / 1/128 | 55.1 / 55.8 dB | at least 45 dB | `top_clean_gi64`, `top_clean_gi128` |
| Clean MER, manual, 6 MHz | 55.7 dB | at least 45 dB | `top_clean_6mhz` |
| Clean MER, two-dimensional, GI 1/64 / 1/128 / 6 MHz | 53.5 / 52.8 / 53.8 dB | at least 45 dB | `top_est2d_clean_*` |
| Frame boundaries, two-dimensional, one and three preambles | order, counts and flush count as the model, no overrun | | `top_est2d_frame_*` |
| Outer 300 carriers, GI 1/128, -10 dB echo at 90% of the guard | 38.1 dB two-dimensional, 22.7 dB frequency-only | | `top_est2d_outer_echo_gi128`, `top_fo_outer_echo_gi128` |
| Clean MER, automatic, offsets -50 / 0 / +50 carriers | 47.9 / 54.0 / 51.1 dB | at least 45 dB | `top_auto_int_m50`, `top_auto_int_p0`, `top_auto_int_p50` |
| Clean MER, automatic, half a carrier | 51.2 dB | at least 45 dB | `top_auto_half_carrier` |
| Clean MER, automatic, 6 MHz with ready low 80% | 46.7 dB | at least 45 dB | `top_auto_clean_6mhz_ready20` |
| Clean MER, automatic, four adjacent windows | 49.3 / 43.4 / 43.9 / 52.4 dB | at least 45 dB | `top_auto_window_0` to `_3` |
| Clean MER, automatic, 20 ppm and 3.3 carriers | 31.8 dB | at least 45 dB | `top_auto_clean_gi64` |
| 35 dB AWGN, 50 carriers, 100 ppm, -10 dB echo, automatic, GI 1/64 / 1/128 / 6 MHz | no lock (14.7 / 13.4 / 16.2 dB against the float model's 33.6 / 32.2 / 33.9 dB) | within 0.5 dB of the float model | `top_auto_awgn35_*` |
| 35 dB case with offsets set in the manual registers | 32.65 dB (model 32.66 dB) | | `top_awgn35_offsets_echo` |
| 35 dB case with a -10 dB echo, two-dimensional, manual | 33.90 dB (float model 34.03 dB) | | `top_est2d_awgn35_echo` |
| First data cell after reset release, automatic, clean | 7.2 to 7.9 symbols frequency-only, 10.2 to 10.9 two-dimensional | within 24 symbols | `top_auto_*`, `top_est2d_auto_*` |
| First data cell, automatic, 100 ppm, 50 carriers, preamble in the fill | first cell after 7.95 symbols, no lock | within 24 symbols | `top_auto_first_cell` |
| Offsets of plus or minus 51 carriers, noise alone | TIMEOUT, no LOCK | no false lock | `top_auto_int_m51`, `_p51`, `top_auto_noise_only` |
| Overrun dropping a preamble, a data symbol | later cells bit-exact | | `top_auto_overrun_*`, `top_est2d_auto_overrun` |
| Ready low on 80% of cycles | no loss, bit-exact | no lost sample | `top_ready20`, `top_auto_clean_6mhz_ready20` |
| Weight against MER, median per symbol | within 0.4 to 6.6 dB | 10 dB (test tolerance) | `top_weights_*`, `top_clean_*`, `top_est2d_*` |
| Notches, several and close together | 52.3 to 55.7 dB, data cells per symbol as the model | | `top_notch_*` |
| Ingress tone on CP 96 | 55.3 dB, only its carrier flagged | | `top_ingress_cp96`, `top_meas_ingress_cp96` |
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
| 35 dB target with 100 ppm, automatic (`top_auto_awgn35_*`) | Missed, no lock, bit-exact with the model. At 100 ppm the window drifts several samples before the loops close, the coarse walk takes it back at about 0.6 sample a symbol, and the window then slips once a symbol while the clock loop pulls in, so the lock detectors never agree within the case. A rate before the timing reference (an earlier clock loop, or a rate from the coarse timing) is not built |
| First valid cell within 24 symbols at 100 ppm (`top_auto_first_cell`) | Missed for the same reason: the first cell comes after 7.95 symbols, but the block does not lock |
| Clean automatic MER at 20 ppm (`top_auto_clean_gi64` and the four automatic reset tests) | 31.8 dB. The six symbols released in FRAME, before the clock and carrier corrections apply, reach 27.0 dB because of the uncorrected 20 ppm offset. Holding symbols back until the corrections apply is not built |
| Windows 1 and 2 of four adjacent windows (`top_auto_window_1`, `_2`) | 43.4 and 43.9 dB, bit-exact with the model, cause not analysed |
| Timing jumps | The clock loop integrates a one-sample jump of the signal as a rate (`top_auto_slip_drop` and `top_auto_slip_repeat` pass bit-exact at 29.6 dB over all symbols). The framer's peak offset that would tell a jump from a drift is not read yet. In two-dimensional mode the symbols around an input sample slip reach 11.2 and 9.6 dB (`top_est2d_auto_slip`) |
| Lock loss with the signal gone (`top_auto_signal_gap`, `top_auto_timing_jump`, `top_est2d_auto_lock_loss`) | Bit-exact with the model, LOCK_LOST and the second LOCK come, but the data symbol released while still locked after three preamble votes carries l = 0, so its cells are not data cells of the sent symbol. In two-dimensional mode the symbols after the relock also reach only 30.2 dB, not analysed |
| Ingress on CP 96, other groups (`top_meas_ingress_cp96`) | Only CP 96 is flagged, but the pilot that replaces the tone is predicted from earlier pilots only, so another group's MER moves 1.72 dB (0.5 dB allowed) and a median weight 9.0 dB (1 dB allowed) |
| MER word at high MER (`top_meas_notch_reversed`) | One word is 0.094 dB from the floating-point average against 0.05 dB at 54.8 dB, because the 4096-QAM decision points are rounded to 1/256 |
| Two-dimensional notches at GI 1/128 (`top_est2d_notch_gi128`) | 43.2 dB against 45 dB, bit-exact with the model, lowest on the symbols at the ends of the timeline |
| Weights after a channel change (`top_est2d_echo_midrun`) | The MER recovers at a symbol boundary after the class changes, but the noise states fall by a quarter a symbol, so the median weight trails the MER by up to 31 dB for four symbols |
| Noise estimate with a strong echo (`est_core_noise_gi128`, `est_core_noise_echo`) | 4.4 to 4.8 dB above noise plus estimate error near the span ends |
| Filter class in frequency-only mode | Chosen only by register (class 0 unless forced). The measured class is used in two-dimensional mode |
| Disabling the datapath in two-dimensional mode | The held symbols are discarded with every other symbol in flight, not flushed, because the datapath reset ends them at once |
| Timing and area | Not closed. `make synth` on the revision before two-dimensional mode gave slow-corner slack of -51.7 ns (estimator, a 561-load select net in the filter window that the fanout repair leaves), -2.9 ns (front end, AGC), -1.7 ns (loops, arctangent) and +0.58 ns (equalizer) against the 1.37 ns aim, and 20.5 mm2 with 40 macros. See `doc/synthesis.rst` |
| Front-end area | Shared multipliers cut the front end by about 24% in a generic Yosys count, short of the 0.8 mm2 aim. The Farrow resampler can be needed every 4 clocks and cannot be shared further |
| Manual mode and l | A wrong `MAN_LMOD` is held, not corrected, until the next preamble (`top_lmod_wrong_manual`) |
| Not run | `make pnr`, the gate-level run from X, and `make synth` of this revision |
