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
  DC, IQ, AGC,     correlator,      radix-4    LS pilots,       reciprocal,      elastic buffer,
  NCO, Farrow      framing, slips   3 buffers  noise per group  weights          output register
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
| 7 Tracking loops | CPE per symbol, second-order carrier loop, clock loop with coarse timing walk and slips | Slip phase step and timing jumps (see known issues) |
| 8 Channel estimator | Frequency-only mode with segment ends, in-symbol noise estimate per group of 48 carriers, grid export to the CIR slot | Two-dimensional mode |
| 9 Equalizer | Reciprocal, zero-forcing cell, weight | |
| 10 Measurement | MER per carrier group (1 to 64 carriers), ingress flags on data carriers, echo profile, strongest echoes and delay spread from the CIR, timing, frequency and frame lock detectors | Ingress flags on pilot carriers |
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
| Clean MER, automatic, offsets -50 / 0 / +50 carriers | 45.7 / 54.0 / 51.1 dB | at least 45 dB | `top_auto_int_m50`, `top_auto_int_p0`, `top_auto_int_p50` |
| Clean MER, automatic, half a carrier | 51.2 dB | at least 45 dB | `top_auto_half_carrier` |
| Clean MER, automatic, 6 MHz with ready low 80% | 46.7 dB | at least 45 dB | `top_auto_clean_6mhz_ready20` |
| Clean MER, automatic, four adjacent windows | 49.3 / 43.4 / lock lost / 52.4 dB | at least 45 dB | `top_auto_window_0` to `_3` |
| 35 dB AWGN, 50 carriers, 100 ppm, -10 dB echo, automatic | no lock | within 0.5 dB of the float model | `top_auto_awgn35_*` |
| 35 dB case with offsets set in the manual registers | 32.65 dB (model 32.66 dB) | | `top_awgn35_offsets_echo` |
| First data cell after reset release, automatic, clean | 7.3 to 7.9 symbols | within 24 symbols | `top_auto_*` |
| First data cell, automatic, 100 ppm, 50 carriers, preamble in the fill | no lock | within 24 symbols | `top_auto_first_cell` |
| Offsets of plus or minus 51 carriers, noise alone | TIMEOUT, no LOCK (the two 51-carrier tests then fail on a loop-checker assertion after the restart) | no false lock | `top_auto_int_m51`, `_p51`, `top_auto_noise_only` |
| Ready low on 80% of cycles | no loss, bit-exact | no lost sample | `top_ready20`, `top_auto_clean_6mhz_ready20` |
| Weight against MER, median per symbol | within 0.4 to 6.6 dB | 10 dB (test tolerance) | `top_weights_*`, `top_clean_*` |
| Echo profile, strongest echo | 20.00 samples, -6.18 dB, as the model | | `top_meas_echo20` |
| MER words against a floating-point average | 0.061 dB worst (1 carrier, 8 cells) | 0.1 dB (specification) | `top_meas_mer_group1` |
| FFT SQNR against NumPy, worst case (tone between bins) | 68.9 dB | at least 60 dB | `fft_tone` |
| CIR SQNR against NumPy's inverse FFT | 73.0 dB | at least 60 dB | `fftu_cir` |
| FFT transform, last sample to done | 6,201 clocks | 6,144 plus pipeline | `fftu_basic` |
| Farrow interpolation error over the span, 8 / 6 MHz | -64.4 / -69.1 dB | at most -55 dB | `fe_farrow_8m`, `fe_farrow_6m` |
| NCO spurs | -99.2 dBc | at most -80 dBc | `fe_nco_spur` |
| Reciprocal error | -76.9 dB | at most -65 dB | `eq_random` |
| Frequency interpolation error, flat channel | -62.7 dB | at most -52 dB | `est_flat_gi64` |
| Line and branch coverage of `rtl/` | 97.1% / 97.0% | at least 90% | `make coverage` |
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
| 35 dB target with 100 ppm, automatic (`top_auto_awgn35_*`) | Missed, no lock. The clock loop's walk and pull-in take more symbols than the case holds, and every window slip moves the CPE by the ramp at the continual pilots' centroid, which the carrier loop and the frequency detector take as phase error. Removing the centroid's step is not exact (5,225 or 3,746 units against a predicted 3,571, by where the signal sits in the window) |
| First valid cell within 24 symbols at 100 ppm (`top_auto_first_cell`) | Missed for the same reason. Clean automatic cases give their first cell after 7.3 to 7.9 symbols |
| Timing jumps | The clock loop integrates a one-sample jump of the signal as a rate of about 38 ppm (`top_auto_slip_drop` and `top_auto_slip_repeat` pass bit-exact at 29.6 dB over all symbols). The framer's peak offset that would tell a jump from a drift is not read yet |
| Rotated back-off | The estimator derotates by `woff` alone, so a window that drifts late puts the first path below its delay band |
| Lock loss and restarts (`top_auto_signal_gap`, `top_auto_timing_jump`, `top_auto_int_m51`, `top_auto_int_p51`) | Design and model disagree on the symbols released while the signal is gone, and the loop checker fires after a timeout restart |
| Overruns in automatic mode (`top_auto_overrun_*`) | Symbol count one short of the model's, not yet analysed |
| Ingress on CP 96 (`top_ingress_cp96`, `top_meas_ingress_cp96`) | The frequency-only filter spreads a tone on a grid pilot, so a neighbouring pilot carrier is flagged too and one symbol's weight stays above its MER |
| Notches close together (`top_notch_multi_gi128`, `top_notch_short_segment`) | A segment with fewer than two grid pilots gets no delay slope, about 20 dB on its cells |
| Reversed notch (`top_notch_reversed`) | START above STOP is neither defined nor refused |
| Two-dimensional estimation | Not built: `CTRL.EST_2D` is ignored, the emitted class stream is unused, and the preamble bypass and the flush are missing |
| Timing and area | Not closed. `make synth` gave slow-corner slack of -51.8 ns (estimator, through its noise table in flops), -3.1 ns (front end, AGC), -1.8 ns (loops, arctangent) and +0.58 ns (equalizer) against the 1.37 ns aim, and 19.6 mm2 with 39 macros. See `doc/synthesis.rst` |
| Front-end area | Shared multipliers cut the front end by about 24% in a generic Yosys count, short of the 0.8 mm2 aim. The Farrow resampler can be needed every 4 clocks and cannot be shared further |
| Manual mode and l | A wrong `MAN_LMOD` is held, not corrected, until the next preamble (`top_lmod_wrong_manual`) |
| Not run | `make pnr` and the gate-level run from X |
