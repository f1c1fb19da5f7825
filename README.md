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
| 1 Registers and sequencer | Full register map, S0 table, datapath reset, manual mode, automatic walk from AGC to LOCKED with state timeouts, sample-defined restarts, loops closed at the first boundary in FRAME, FILL entered on the timing lock and the loops' settled flag, release point at the FILL entry plus `TIMEOUT_B.HOLD`, interrupt | |
| 2 Front end | Input-rate check, DC, IQ and AGC loops, DC gears from the first framed boundary of every run outside held windows, with the correction taken at framed boundaries and a zone of erased data cells near 0 Hz sized by the age of the estimate, AGC gears at the start of every automatic run, DC hold where a carrier less than one carrier from tuner 0 Hz can carry a returning pilot, 24-bit NCO, cubic Farrow, corrections and restart at sample-defined points, shared multipliers | |
| 3 Time synchronizer | Guard correlator (Ng 32 and 64), guard detection, timing, fractional CFO, sample-defined framing start with a back-off into the guard, slips, per-symbol ratio and peak offset | |
| 4 FFT engine | Radix-4 DIF, one butterfly per clock, block floating point, three buffers, probe, drain, drop, overrun rule, 1024-point CIR slot | |
| 5 Pilot generator | r_k table, cell classes, two class streams, S0 reads, CP list | |
| 6 Acquisition | Probe pass, preamble vote, integer offset search over plus or minus 50 carriers, l mod Dy after gaps, release with descriptor, drop of symbols framed before the release point or with a correlation ratio below the guard threshold | |
| 7 Tracking loops | CPE per symbol on pilots referred to the window of the last slope update, each rotated back by the ramp of the pass's own slope in automatic mode, second-order carrier loop with one start per timing reference, clock loop that keeps the timing it finds as its zero, coarse walk of up to eight samples, fast first rate update and settling update, slips, and a jump path that takes a timing step out with Farrow position steps over two updates | A position step is not carried to the estimator (see known issues) |
| 8 Channel estimator | Frequency-only and two-dimensional modes: symbol buffer of three data symbols, pilot history, linear time interpolation over Dy = 4, polyphase frequency interpolation on the Dx or Dx·Dy grid, preamble bypass, whole-symbol merge, timeline closing at a break with two pilot-history banks, flush with counter; input derotation with the framer's back-off in automatic mode; segment ends, short segments, pilot outlier replacement interpolated from both sides, a pilot that stands out below the outlier rule kept out of the CP limit, noise per group of 48 carriers with span-end residuals left out, group states scaled down when the average falls and grid residuals limited by a CP reference, filter class from the measured delay spread (two-dimensional mode), grid export to the CIR slot | Measured filter class in frequency-only mode |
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
| `make pnr` | Layout of each of the twelve units alone in the OpenROAD flow from one configuration and constraint file, with checks of routing, DRC, supplies and setup and hold slack at both corners (outside CI; `doc/synthesis.rst` section 7) |
| `make gate` | The `read_slang` netlist of `cpd_top` against the RTL on `top_clean_gi64` and replayed from X in Icarus, and the mapped netlist of `make synth` replayed from X in Icarus for `GATE_CLOCKS` clocks (outside CI) |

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
| Clean MER, manual, GI 1/64 / 1/128 | 55.4 / 56.1 dB | at least 45 dB | `top_clean_gi64`, `top_clean_gi128` |
| Clean MER, manual, 6 MHz | 55.9 dB | at least 45 dB | `top_clean_6mhz` |
| Clean MER, two-dimensional, GI 1/64 / 1/128 / 6 MHz | 53.5 / 52.8 / 53.8 dB | at least 45 dB | `top_est2d_clean_*` |
| Frame boundaries, two-dimensional, one and three preambles | order, counts and flush count as the model, no overrun | | `top_est2d_frame_*` |
| Outer 300 carriers, GI 1/128, -10 dB echo at 90% of the guard | 38.1 dB two-dimensional, 22.7 dB frequency-only | | `top_est2d_outer_echo_gi128`, `top_fo_outer_echo_gi128` |
| Clean MER, automatic, offsets -50 / 0 / +50 carriers | 54.5 / 54.5 / 54.3 dB, worst symbol 53.57 / 53.46 / 51.84 dB | at least 45 dB on every symbol | `top_auto_int_m50`, `top_auto_int_p0`, `top_auto_int_p50` |
| Clean MER, automatic, half a carrier | 54.5 dB, worst symbol 53.20 dB | at least 45 dB on every symbol | `top_auto_half_carrier` |
| Clean MER, automatic, 6 MHz with ready low 80% | 53.9 dB, worst symbol 51.68 dB | at least 45 dB on every symbol | `top_auto_clean_6mhz_ready20` |
| Clean MER, automatic, four adjacent windows | 51.4 / 51.9 / 52.0 / 52.1 dB, worst symbol 48.77 / 50.65 / 50.70 / 49.69 dB | at least 45 dB on every symbol | `top_auto_window_0` to `_3` |
| Clean MER, automatic, 20 ppm and 3.3 carriers, also after a soft or hard reset in acquisition and in tracking | 54.03 dB, worst symbol 52.37 dB | at least 45 dB on every symbol | `top_auto_clean_gi64`, `top_auto_*_reset_*` |
| Clean MER, automatic, signal 0.25 / 0.5 elementary sample off the grid | 55.53 / 53.58 dB, worst symbol 54.60 / 52.12 dB | at least 45 dB on every symbol | `top_auto_frac_quarter`, `top_auto_frac_half` |
| Clean MER, automatic, two-dimensional, signal 0.5 elementary sample off the grid | 53.22 dB, worst symbol 50.95 dB | at least 45 dB on every symbol | `top_est2d_auto_frac_half` |
| Clean MER, automatic, tuner clock +20 / -20 ppm | 55.23 / 54.38 dB, worst symbol 54.25 / 52.94 dB | at least 45 dB on every symbol | `top_auto_ppm_p20`, `top_auto_ppm_m20` |
| Relock after five symbols of noise, after a gap, after a gap in two-dimensional mode | worst symbol after the relock 54.11 / 53.35 / 50.06 dB, phase bound on outside the span from the gap to its restart | at least 45 dB on every symbol | `top_auto_relock_noise`, `top_auto_signal_gap`, `top_est2d_auto_lock_loss` |
| GI 1/128 found from reset, 10 and 6 acquisitions at other offsets and delays | guard found and first valid cell within 13.2 to 16.1 symbols in every run, worst symbol 46.19 / 45.58 dB over the valid cells | within 24 symbols, at least 45 dB on every symbol | `top_reset_guard_sweep`, `top_reset_guard_phase` |
| 35 dB AWGN, 50 carriers, 100 ppm, -10 dB echo, automatic, GI 1/64 / 1/128 / 6 MHz | 33.72 / 29.75 (listed) / 33.75 dB against the float model's 33.68 / 33.57 / 33.95 dB, first valid cell after 16.78 / 19.34 / 15.92 symbols, LOCK in each | within 0.5 dB of the float model | `top_auto_awgn35_*` |
| 35 dB case at three other windows with other noise draws and preamble positions | 33.79 / 33.80 / 33.73 dB against the float model's 33.98 / 33.93 / 33.71 dB, first valid cell after 18.11 / 22.53 / 18.30 symbols | within 0.5 dB of the float model, within 24 symbols | `top_auto_awgn35_w205195`, `_w457822`, `_w93456` |
| 35 dB case without the noise, automatic, 100 ppm / 0 ppm | 49.82 dB against the float model's 44.58 dB and the 0 ppm case's 51.05 dB (listed) on the same symbols / 51.03 dB against the float model's 50.84 dB | within 0.5 dB of the float model and of the 0 ppm case | `top_auto_echo_clean_gi64`, `top_auto_echo_clean_vs_0ppm`, `top_auto_echo_clean_0ppm` |
| 35 dB case with offsets set in the manual registers | 32.65 dB (model 32.66 dB) | | `top_awgn35_offsets_echo` |
| 35 dB case with a -10 dB echo, two-dimensional, manual | 33.89 dB (float model 34.03 dB) | | `top_est2d_awgn35_echo` |
| First data cell after reset release, automatic, clean | 13.2 to 19.9 symbols frequency-only, 16.2 to 16.9 two-dimensional | within 24 symbols | `top_auto_*`, `top_est2d_auto_*` |
| First valid data cell, automatic, 100 ppm, 50 carriers, preamble in the fill | 15.96 symbols (first cell 14.92), LOCK, 51.15 dB, worst symbol 49.22 dB | within 24 symbols | `top_auto_first_cell` |
| Offsets of plus or minus 51 carriers, noise alone | TIMEOUT, no LOCK | no false lock | `top_auto_int_m51`, `_p51`, `top_auto_noise_only` |
| Input sample skipped or repeated in a scattered-pilot symbol, automatic | 52.84 / 52.64 dB, the symbols either side 54.24 and 54.53 / 53.22 and 54.40 dB | within the clean bound | `top_auto_slip_drop`, `top_auto_slip_repeat` |
| Input sample dropped after LOCKED, in the guard / in the useful part | phase bound kept, worst symbol 53.87 / 54.05 dB | at least 45 dB after the slipped symbol | `top_auto_slip_guard_cp`, `top_auto_slip_useful` |
| Input sample repeated / skipped after LOCKED on a signal held 0.49 sample late / early, pilot centroid 277 bins off; late at a second window | phase bound kept, 54.13 / 55.40 / 53.32 dB, worst symbol 52.72 / 54.17 / 49.88 dB | phase bound, at least 45 dB | `top_auto_slip_held_late`, `_early`, `_late_w185929` |
| Walk before the clock reference at -20 ppm, frames of 12 and of 40; -3.04 carriers with a -8 dB echo, two-dimensional | 55.22 / 56.31 / 52.69 dB, worst symbol 53.37 / 54.52 / 49.17 dB | at least 45 dB on every symbol | `top_auto_walk_m20`, `_frame40`, `top_auto_offset_echo_2d` |
| Input stopped after a symbol's window | no assertion, 55.43 dB | | `top_auto_input_stop` |
| Signal one sample later while locked, timing jump of 1500 samples | 49.88 dB without LOCK_LOST / LOCK_LOST, relock and 54.56 dB, worst symbol 53.22 dB | | `top_auto_jump_small`, `top_auto_timing_jump` |
| Release point with `TIMEOUT_B.HOLD` 2, two symbols lost to the ratio | first released symbol and drops as the model | | `top_auto_release_hold`, `top_auto_short_gap` |
| Overrun dropping a preamble, a data symbol | later cells bit-exact | | `top_auto_overrun_*`, `top_est2d_auto_overrun` |
| Ready low on 80% of cycles | no loss, bit-exact | no lost sample | `top_ready20`, `top_auto_clean_6mhz_ready20` |
| Two-dimensional timeline breaks (frames of 5 to 7 data symbols) with ready low for one symbol period or on 80% of cycles | no overrun, no lost symbol, bit-exact, 48.43 / 49.50 / 51.49 dB | no lost sample | `top_est2d_break_*` |
| Centre carrier on a returning pilot, registers at reset, manual mode at the usual input level (symbols 0 and 1 dropped during the AGC gears); DC on the input | 56.06 / 56.16 / 56.19 dB, worst symbol 55.26 / 55.08 / 55.30 dB; 56.15 dB, worst symbol 54.88 dB | at least 45 dB on every symbol | `top_reset_dc_*` |
| Half a carrier off with a returning pilot on the carrier either side of 0 Hz, DC loop at its reset settings | 56.69 / 56.85 dB, worst symbol 55.32 / 55.95 dB | at least 45 dB on every symbol | `top_dc_half_carrier_up`, `_down` |
| Tuner DC of a few LSB with continual pilot 96 at 0 Hz, eight hold windows, registers at reset | worst symbol 54.63 to 55.84 dB, `FE_DC_STAT` within 2 front-end LSB of 8 times the DC | at least 45 dB on every symbol | `top_dc_pilot_q*` |
| Held window with tuner DC: -8 dB echo / automatic mode / two-dimensional | worst symbol 50.06 / 49.38 (first valid cell after 13.60 symbols) / 54.77 dB | at least 45 dB on every symbol | `top_dc_pilot_echo`, `_auto`, `_2d` |
| Half / a quarter of a carrier off with tuner DC, frequency-only, from data symbol 8; two-dimensional half a carrier off, from data symbol 12 | worst symbol 55.93 / 56.04 and 55.16 / 55.02 dB; 46.97 dB, `FE_DC_STAT` within 2 front-end LSB | at least 45 dB on every symbol from the symbol the front-end section states | `top_dc_half_carrier_dc_*`, `top_dc_quarter_carrier_dc_*` |
| Held windows: scattered pilot at 0 Hz (every cell, and the valid cells alone), continual pilot returning every fourth symbol, held pilot first in its segment after a notch (frequency-only / two-dimensional), two-dimensional with a preamble of four symbols, hold toggled by the carrier loop, restart with tuner DC | worst symbol 55.34 / 55.56 / 54.84 / 55.45 / 55.25 / 50.89 / 48.72 dB | at least 45 dB on every symbol | `top_dc_sp_hold_erased`, `top_dc_pilot_fourth`, `top_dc_held_notch_first`, `_first_2d`, `top_dc_pilot_2d_preamble4`, `top_dc_hold_toggle_auto`, `top_dc_restart_auto` |
| Hold toggled by the carrier loop, two-dimensional, window centre on continual pilot 2016, signal ending at the window borders / from carrier 0 to 400 carriers past the window / frames of nine data symbols; the hold itself toggled, signal 0.99976 carrier low | 56.31 / 54.55 / 55.00 dB, worst symbol 54.58 / 51.91 / 50.53 dB; 56.41 dB, worst symbol 54.63 dB, bit-exact with the model | at least 45 dB on every symbol | `top_dc_hold_toggle_auto_2d`, `_wide`, `_frames`, `top_dc_hold_toggle_edge_auto_2d` |
| Registers at reset, automatic, complex input RMS 256 / 362 / 724 / 1024 LSB | first valid cell after 14.53 / 14.66 / 16.78 / 14.91 symbols, LOCK in each, worst symbol 48.39 / 49.21 dB; 46.02 / 30.10 dB against the float model's 46.86 / 30.71 dB on the clipped input (listed) | within 24 symbols; 45 dB on every symbol, or within 0.5 dB of the float model where the input clips | `top_reset_agc_rms*` |
| Registers at reset, manual, complex input RMS 256 / 362 / 724 / 1024 LSB (symbols 0 and 1 dropped during the AGC gears) | first valid cell after 3.22 symbols, worst symbol 49.60 / 53.66 dB; 50.48 / 30.91 dB against the float model's 51.43 / 31.47 dB on the clipped input (listed) | within 24 symbols; 45 dB on every symbol, or within 0.5 dB of the float model where the input clips | `top_reset_agc_manual_rms*` |
| Registers at reset, automatic, lock loss and relock at 256 LSB | first valid cell after 13.69 symbols, worst symbol 45.90 dB | at least 45 dB on every symbol | `top_reset_agc_restart_rms256` |
| Clean data symbol beside 4096-QAM corner points, preamble threshold at reset; CPs of one symbol spoiled | 52.20 dB, worst symbol 49.91 dB, at the usual input level in manual mode; 53.22 / 53.43 dB | at least 45 dB | `top_reset_vote_neighbours`, `top_reset_spoiled_cps*` |
| Reserved cells at the wrap of (21.49) | data cells per symbol as (21.49), 55.70 dB | | `top_s0_wrap` |
| Weight against MER, median per symbol | within 0.8 to 8.5 dB in the passing tests | 10 dB (test tolerance) | `top_weights_*`, `top_clean_*`, `top_est2d_*`, automatic tests with noise |
| Weight against MER on a static echo (-6 dB at 19, -10 dB at 40, -3 dB at 8 samples) | two-dimensional 3.17 / 5.08 / 5.22 dB per symbol; frequency-only 9.17 / 12.50 / 21.64 dB per symbol (two listed) and 5.38 / 7.75 / 2.38 dB per group | 10 dB (test tolerance) | `top_est2d_weights_echo*`, `top_fo_weights_echo*` |
| Notches, several and close together | 52.3 to 55.7 dB, data cells per symbol as the model | | `top_notch_*` |
| Ingress tone on CP 96, also with the pilot on the grid in a measured symbol | only its carrier flagged, other groups' MER within 0.10 / 0.13 dB, every symbol's MER outside the tone's group within 0.02 / 0.01 dB, and median weights within 1.00 / 0.75 dB of the same case without the tone | 0.5 dB and 1 dB | `top_ingress_cp96`, `top_meas_ingress_cp96`, `top_meas_ingress_cp96_grid` |
| Ingress tone on CP 96 20 to 300 carriers from either window end, eight tone phases, both guards (carriers 20, 104, 200, 300, 3108 to 3388; signal 400 carriers past the window ends, or ending at the window), on the edge pilot at Kmin or below a notch, and on the first noise measurement after reset | frequency-only: one flag, every symbol's MER outside the tone's group within 0.02 to 0.08 dB and other groups' MER within 0.11 to 0.20 dB of the case without the tone, median weights of other groups within 0.25 to 0.75 dB (1.25 dB at Kmin, listed), start weight gap 0.92 to 2.20 dB; two-dimensional, at these windows and at window 9316 with the tone from the start or from symbol 5: every symbol's MER outside the tone's group within 0.04 dB and median weights within 1.00 dB | 0.5 dB and 1 dB | `top_meas_ingress_cp96_*`, `top_meas_ingress_edge_kmin`, `_edge_notch` |
| Tone 10 dB below a data cell on a scattered pilot, frequency-only, weight of the tone's group and of the groups beside it (mid-window, GI 1/128, group top) | median weight within 2.10 dB of the group's MER; neighbours within 4.11 / 4.96 / 8.52 dB | 10 dB (test tolerance) | `top_fo_weights_ingress_sp*` |
| Tone 10 dB below a data cell on a scattered pilot, frequency-only, weight of the tone's group from data symbol 2 on, presets and a complex RMS of 512 LSB: nine windows across the carrier range with the pilot on the grid at l mod 4 = 0 to 3 and at both guards, three with the tone among the residuals that start the noise states, one on the second grid pilot above Kmin with Kmin on the grid, and two with the -6 dB echo at 19 samples | median weight within 2.29 to 5.31 dB of the group's MER on the nine, 2.34 to 4.41 dB at the start, 7.93 dB above Kmin and 9.13 dB with the echo; 10.20 to 39.12 dB on five further windows (listed) | 10 dB (test tolerance) | `top_fo_ingress_sp_*` |
| Noise 0.3 dB higher on the same stimulus, every group's median weight, GI 1/64 / 1/128 | within 1.39 / 1.78 dB weight gap, groups within 1 dB of the twin | 1 dB | `top_noise_twin_step_gi64`, `_gi128` |
| Echo profile, strongest echo | 20.00 samples, -6.18 dB, as the model | | `top_meas_echo20` |
| MER words against a floating-point average | 0.061 / 0.028 / 0.021 dB at 1 / 8 / 64 carriers a group | 0.1 dB (specification) | `top_meas_mer_group*` |
| FFT SQNR against NumPy, worst case (tone between bins) | 68.9 dB | at least 60 dB | `fft_tone` |
| CIR SQNR against NumPy's inverse FFT | 73.0 dB | at least 60 dB | `fftu_cir` |
| FFT transform, last sample to done | 6,201 clocks | 6,144 plus pipeline | `fftu_basic` |
| Farrow interpolation error over the span, 8 / 6 MHz | -64.4 / -69.1 dB | at most -55 dB | `fe_farrow_8m`, `fe_farrow_6m` |
| NCO spurs | -99.2 dBc | at most -80 dBc | `fe_nco_spur` |
| Reciprocal error | -76.9 dB | at most -65 dB | `eq_random` |
| Frequency interpolation error, flat channel | -62.7 dB | at most -52 dB | `est_flat_gi64` |
| Netlist against RTL | estimator rotator 0 of 199,995 clocks differ; `read_slang` netlist of `cpd_top` 0 of 16,545 beats, and its replay from X 0 differences in 219,552 clocks; mapped netlist not replayed | equal | `gate_est_rotator`, `make gate` |
| Line and branch coverage of `rtl/` | 99.2% / 99.0% | at least 90% | `make coverage` |
| Test-plan cover points | 27 of 28 hit, 1 excluded with its reason | every point | `make coverage` |
| Mutants | 31 rows (29 drawn across units 1 to 9 and 11, 2 of unit 10; one row left the table with its line), 28 run and killed, 2 proved equivalent by eqy, 1 waived | 30 rows, at most 2 waived | `make mutants` |
| Formal proofs | 7 of 7 | | `make formal` |

`make synth`, `make pnr` and `make gate` run outside CI, and `doc/synthesis.rst` gives what
they showed. The block has about 2.6 million cells as synthesized, so `make pnr` lays it out
unit by unit, each unit alone with the same configuration and port constraints. `make pnr`
fails on this revision (see the known issues).

## Known issues

Every item below is a failing test, a missed target or a feature not yet built. The failing
tests are listed with their reasons in `dv/known_issues.list`.

| Item | Reason |
|---|---|
| 35 dB target at GI 1/128 (`top_auto_awgn35_gi128`) | Bit-exact with the model. GI 1/128 locks and gives its first valid cell after 19.34 symbols but reaches 29.72 dB against the float model's 33.57 dB: the echo at 28.8 samples lies near the top of the class-0 band, and the frequency-only estimate of the first and last 300 span cells reads 19 to 26 dB, because GI 1/128 has no span-end prediction. |
| Span ends under a strong echo, frequency-only | A clean signal with one static echo measures 41.41 / 38.95 / 32.66 dB (-6 dB at 19, -10 dB at 40, -3 dB at 8 samples), set by the top 480 window carriers, where the span-end estimate continues a single path, against 51.06 / 48.88 / 48.61 dB in two-dimensional mode (`top_fo_weights_echo*`, which check the weights only). In these cases the signal ends at an edge pilot, so the span-end prediction is not used. Virtual points predicted from the 14 nearest grid pilots and the edge pilot, with a row set for each of the 48 offsets of the edge pilot from the last grid pilot (a table of about 92 kbit), gave 45.4 to 51.4 dB per symbol at the 8-sample echo in the model, and clean symbols 1 to 4 dB lower but above 45 dB. This is not built |
| Position steps in two-dimensional mode (`top_est2d_auto_slip`) | The jump path takes an input slip out with Farrow position steps, but the steps do not reach the window offset, so the time interpolation mixes pilots of two timings (sent symbol 17 at 5.44 dB). Carrying the step in the descriptor, or flushing at it, is not built |
| Clock loop on noise (`loop_track_turn_guard`) | Passes its checks, but at 12 dB per pilot the loop makes five jump updates on noise and never sets the carrier flag |
| Tuner DC at the reset DC loop setting (`top_reset_dc_data_*`, `_mod24_558852_gi128`, `_offgrid_gi128`, `_sp32_gi64`, `_half_down_2d_gi64`) | Bit-exact with the model in `make test`. In the 14 tests of a tuner DC on carriers that are not held, every data symbol reads 50.29 dB or more over the valid cells from the first one out. Where data carriers lie near 0 Hz, FE_DC_STAT after 28 data symbols ends at (34, -35), (76, 1), (62, -53), (52, -37), (52, -26) and (52, -20) against (32, -32), (64, -16), (48, -48), (40, -32), (40, -48) and (48, -16), outside the 2 LSB bound, because no time-domain estimate can tell the tuner DC from those carriers (about 9 front-end LSBs per part RMS). Where a grid carrier is given to the estimator but its step does not return, the gears do not run and FE_DC_STAT ends at (3, -12) against (24, -48). At half a carrier in a held two-dimensional window the whole tuner DC stays until the first entry applies, eight symbols after its report, so sent symbol 2 of `_half_down_2d_gi64` reads 44.35 dB |
| Clipped input at reset (`top_reset_agc_rms724`, `_rms1024`, `top_reset_agc_manual_rms724`, `_rms1024`) | All give their first valid cell within 16.8 symbols, but the cells reach 0.83 / 0.62 dB (automatic) and 1.00 / 0.57 dB (manual) below the float model on the same samples (0.5 dB allowed). The AGC output never clips and the same cases without clipping lose as much: the loss is the noise gain of filter class 0 (row "Filter class in frequency-only mode, clipped input at reset") |
| Ingress tone in the coarse timing (`loop_track_preamble_tone`, `loop_track_restart_tone`) | A tone 10 dB above a data cell on one continual pilot, which the power rule keeps in some symbols, enters the coarse sums that decide the turn of the framed slope. The consistency test leaves it out of the CPE sum only, so in every eighth symbol the slope is turned by a whole turn and the CPE is off by up to 3,090 units (47 milliturns), and θ leaves twice the lock threshold. In the model over 300 random windows and 10 passes each without a channel, 9 of 3,000 passes were off by 60 to 380 milliturns, and none in manual mode |
| Filter class from late echoes | The CIR of the Dx·Dy grid wraps at 42.7 samples (GI 1/64), so an echo past the guard reads as an early path and class 3 is kept; the two-dimensional MER after a -6 dB echo at 80 or 100 samples stays at 23 or 13.5 dB (seen in the model) |
| MER word at high MER (`top_meas_notch_reversed`) | One word is 0.094 dB from the floating-point average against 0.05 dB at 54.8 dB, because the 4096-QAM decision points are rounded to 1/256 |
| Weights on a static echo, per symbol (`top_fo_weights_echo40`, `top_fo_weights_echo8`) | Frequency-only, bit-exact. The median weight follows the groups (the per-group tests pass, 7.75 and 2.38 dB), but the symbol MER is set by the top 480 window carriers at the span end under the echo (14 to 33 dB there against 49 to 57 dB elsewhere), so the weight gap against the symbol MER is 12.50 and 21.64 dB (10 dB allowed) |
| Weights after a channel change (`top_est2d_echo_midrun`, `top_fo_echo_step`, `est_noise_fall`) | On the symbol where an echo appears the two-dimensional residuals report the mixed channel 12 dB above its effect on the cells (13.3 dB gap), frequency-only cells read their group state as it stood at the symbol start and the CP reference holds the grid residuals back (21.91 dB gap on a sudden echo), and frequency-only weights trail an 18 dB fall of the noise by up to 11.6 dB (10 dB allowed) |
| Weights next to ingress on a grid pilot, two-dimensional (`top_est2d_weights_ingress_sp_neighbours`) | The spread term that carries a marked pilot's error into the weights of the cells around it applies in frequency-only symbols only, and the two-dimensional rule never marks the pilot, so the groups beside the tone read weights 20.55 dB above their MER |
| Weights of a scattered-pilot tone's group that no residual measures (`top_fo_ingress_sp_w300024_gi64`, `_w700032_gi128`, `top_fo_ingress_sp_echo19_w530897_gi64`, `_w329551_gi64`) | Frequency-only, bit-exact with the model. The tone's pilot does not stand out, so the CP limit replaces its residual, and no CP residual of its group sees the tone. This happens on the second grid pilot above Kmin and with the -6 dB echo at 19 samples at two windows, and the group reads the clean level, from data symbol 5 on next to Kmin, 32.68 to 39.12 dB above its MER |
| Weights of a scattered-pilot tone's group in the grid symbol under an echo (`top_fo_ingress_sp_echo19_w552513_gi64`) | Frequency-only, bit-exact with the model. The CP residual beside the tone raises the group in each grid symbol, and two residuals of the group lower it by a quarter each in some symbols between, so the cells of the next grid symbol, which read the group state as the symbol started, are 10.20 dB above their MER (10 dB allowed) |
| Ingress on the edge pilot at Kmin, weights (`top_meas_ingress_edge_kmin`) | Bit-exact with the model, one flag and every symbol outside the tone's group within 0.02 dB, but the flagged edge pilot hands the left anchor to the first grid pilot, whose copies in the virtual points bias its residuals low, and the median weight of group 8 moves 1.25 dB (1 dB allowed) |
| Window after the clock loop settles (model self-test `bt_auto_loops_settle`) | The clean 20 ppm run settles its word and rate, but its last window lies 0.225 sample from the signal against the check's 0.05. The loops close at the first boundary in FRAME, and the clock loop keeps the static delay found at its reference, which the loop section allows up to half a sample |
| Look-ahead bound next to a replaced pilot (design review T3) | The estimator section's bound of 11·P cells exceeds the 1,024-cell line at P = 96, where the line stops its input. The outlier unit test reaches 10·P. Whether 11·P occurs is not settled |
| Held pilot next to ingress (design review V6, `est_outlier_tone_held_late`, `est_outlier_tone_below_held`) | Frequency-only, bit-exact with the model. The held pilot's replacement reads a neighbouring pilot that the tests replace as formed. With a tone on the continual pilot one grid interval above the held pilot, the reports that read it are held back, but the window's data cells outside the tone's group read 19.13 dB worse in the symbol where both lie on the grid (0.5 dB allowed). With the tone one grid interval below, the reports are sent and carry the tone 49.65 dB above a pilot's noise, and the cells read 22.83 dB worse |
| Disabling the datapath in two-dimensional mode | The held symbols are discarded with every other symbol in flight, not flushed, because the datapath reset ends them at once |
| AGC gears over a preamble, manual two-dimensional mode (`top_reset_agc_manual_2d_preamble`) | The gears end on the preamble's power, 0.39 dB below that of a data symbol, and AGC_SHIFT takes the rest out over several symbols, which the time interpolation mixes: symbols 2 and 3 reach 40.38 and 44.64 dB |
| Filter class in frequency-only mode, clipped input at reset | The class is chosen only by register (class 0 unless forced). Class 0 passes most of the pilot noise (gain 0.94), about 0.69 dB of MER at any SNR, which is the loss of the clipped reset cases against the float receiver. A measured class for frequency-only mode was tried and is not in this revision |
| Timing and area | Not closed. `make synth` was last run on RTL without this revision's timing edits (estimator noise product and hold-term queue, equalizer reciprocal, front-end IQ stage, loop arctangent) and gave slow-corner slack after fanout repair of -1.55 ns (estimator; 311 failing endpoints), -0.12 ns (loops), -0.11 ns (equalizer), -0.06 ns (front end), +1.89 / +6.86 ns (FFT / pilot generator), every unit meeting setup at the fast corner, and 36.3 mm2 with 47 macros (estimator 14.51 mm2 against an aim of about 2 mm2, front end 2.03 mm2 against about 0.8 mm2). With the edits, standalone runs give the estimator -1.92 ns (grid screen), the front end -1.25 ns from a port and +0.47 ns from registers, and the equalizer +1.38 ns; the loop unit was not timed again. See `doc/synthesis.rst` |
| Layouts (`make pnr` fails) | Five units are laid out to the end: `lock`, `regs`, `pilot` and `acq` pass every check, and `ts` misses hold at the slow corner by 0.011 ns on two data inputs of its 4096 x 16 macro (hold time 0.486 ns), because the 0.2 ns margin set with global-routing parasitics was lost in extraction. `fmt` does not route globally (the two 2048 x 64 macros face each other and the channel's mouth has no horizontal capacity under a TopMetal1 stripe's via stacks; a wider halo with rows cut at it moved the failure to detailed placement of repair buffers in the channel). The runs of `meas`, `fft`, `eq`, `fe` and `est` were stopped before the end to free the machine and `loop` was not started: `est` (1.13 million cells) and `loop` (0.76 million) are far beyond a layout in a working day, and `eq`, `fe`, `est` and `loop` have changed RTL that no layout has seen. No layout was run again after the last change of RTL or configuration except these five units, whose RTL and configuration are those of this revision |
| Front-end area | Shared multipliers cut the front end by about 24% in a generic Yosys count, short of the 0.8 mm2 aim. The Farrow resampler can be needed every 4 clocks and cannot be shared further |
| Held data cells, review row V3 (`top_reset_dc_far_ppm_auto`) | Bit-exact with the model. The held-cell correction steps the DC by the nominal symbol length, so at 100 ppm with the held bin 50 carriers from the centre the cell on 6960 reads 35.85 to 44.58 dB in sent symbols 24 to 26 against 45 dB |
| Cells near 0 Hz at a fractional offset (`top_reset_dc_near_half_clean_gi64`, `_near_half_gi64`, `_near_quarter_2d_gi64`) | Bit-exact with the model. Every data symbol reads 53.31 dB or more over the valid cells, but the valid data cells within 64 carriers of 0 Hz read 42.39 / 38.98 / 43.72 dB at worst against 45 dB (the two-dimensional case without tuner DC 45.06 dB). The scattered pilots inside the zone carry the error of the DC estimate, and the interpolation spreads it up to about 40 carriers past the zone edge, mostly in the symbols whose pilot lies next to 0 Hz. Replacing those pilots leaves a gap of 96 carriers in frequency-only mode, which costs about 22 dB under an echo |
| Tones on continual pilots replaced without the tests, review rows V4 to V8 (`top_meas_ingress_replaced_held4176_2d`, `_held3456_2d_gi128`, `_notch96_2d`, `_margin3504_2d`, `top_meas_held4176_frames6_2d`, `loop_track_held_toggle_tone`, `loop_track_preamble_first_tone`) | Bit-exact with the model. In the two held windows every symbol outside the tone's group stays within 0.5 dB of the case without the tone, but the held carrier is flagged as ingress beside the tone, because its pilot leaves against its replacement and carries the tuner DC until the reports remove it. The same window without the tone, in frames of six data symbols, leaves its erased held data cells out of the MER words, but still flags the held carrier and continual pilot 4188 beside it (21.52 dB against a group MER of 35.78 dB, cause not isolated). With a notch ending 6 carriers below CP 96, data symbol 1 moves 0.82 dB and a group's median weight 1.50 dB, cause not isolated. A tone in the span margin leaves the window within 0.05 dB and raises no flag, but its test expects a flag on the margin carrier, which the ingress flags cannot name. The loop bench takes jump updates and 2.18 and 3.45 ppm against 1 ppm with the tone next to a toggling hold and after a first-pass preamble in automatic-mode passes |
| Noise of the shortened replacement rows (design review V6) | Where the held carrier lies between two continual pilots on the Dx grid (between CPs 780 and 804, about 12 window positions in 3408), the held pilot's replacement takes row B on top of U, and in the model at 35 dB the window cells read 0.87 to 2.62 dB worse per symbol than under the full rows, 3.4 to 7.6 dB over spans 1900 to 2500. The doubled noise value of a held data cell next to a shortened row does not cover its report's extra noise, so its weight can be up to about 9 dB high. No test covers either |
| Manual mode and l | A wrong `MAN_LMOD` is held, not corrected, until the next preamble (`top_lmod_wrong_manual`) |
| Strong tone on a scattered pilot | A tone 10 dB above a data cell on a scattered pilot is replaced by the outlier rule in its grid symbols and never measured, so the tone's group reads 56 to 58 dB against a MER of about 6.5 dB in the symbols where the tone lies on a data cell (seen in the model, no test). A grid symbol's cells read the group state from the symbol start, so a tone that is not marked reaches them one symbol late |
| Ingress tone with the latched DC correction (`top_meas_ingress_cp96`) | Bit-exact with the model. With a tone 10 dB above a data cell on CP 96, 700 carriers below 0 Hz, the tone's pilot escapes the outlier rule in data symbol 10, so the cells up to 30 carriers beside it keep a nonzero weight at about -2 dB and the cells outside the tone's group read 22.70 dB against 29.33 dB without the tone. In the model the symbol reads 29.35 dB with DC_FREEZE set or with D following A in every sample, so the latched correction moves a marginal decision of the outlier rule |
| Checks of the timing stages | The estimator's input register stage and its front end's credits are checked by simulation checkers only, with no formal proof. The back end's registered filter row assumes that a symbol's first filtered cell arrives at least a clock after its settings, which no checker holds (a trial check over the est tests and eight top-level tests found differences only on bypassed cells with zero taps). The timeline still forms the FFT's ready from the FFT's and the pilot generator's valids in the same clock |
| CI duration | `.ci/run` on a clean clone with an empty HOME took 54 minutes, against the half hour aimed at. Verilator splits the testbenches' large functions (`--output-split-cfuncs 2000` in `dv/run_tests.py`), which brought the coverage build of a loop testbench from about 20 minutes to under a minute |
| Not run | `make synth` on this revision's RTL, and layouts of seven units (see Layouts). The mapped netlist runs only as a replay from X of the first `GATE_CLOCKS` clocks (2,000 by default, before the first output beat at clock 41,437), because Verilator 5.052 does not simulate the IHP cell models correctly and Icarus needs about 1.3 s a clock and 20 GB to compile it. That replay has not been run, because no mapped netlist of this revision exists |
