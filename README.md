# Coping-Demod

Coping-Demod is a DVB-C2 OFDM inner receiver for one 8 MHz tuning window, written in
SystemVerilog for IHP SG13G2 at 73.143 MHz. It takes 12-bit complex samples at 128/7 MS/s and
delivers equalized data cells with an 8-bit channel-state weight on an AXI4-Stream master, with
APB4 registers and one interrupt. Preamble symbols leave as raw FFT cells for an L1 decoder.

```
 in_valid/in_i/in_q                                                              m_axis_*
   |                                                                                ^
 [2 front end] -> [3 time sync] -> [4 FFT] -> [8 estimator] -> [9 equalizer] -> [11 formatter]
  DC, IQ, AGC,     correlator,      radix-4    LS pilots,       reciprocal,      elastic buffer,
  NCO, Farrow      framing          3 buffers  interpolation    weights          output register
                                      |  ^          ^
                                      v  |          |
                                 [6 probe pass] [5 pilot generator] <- S0 table
                                      |
                                 [7 CPE]
 APB4, irq <-> [1 registers and sequencer]
```

## Features

The following table lists the units and what this release contains.

| Unit | In this release | Not yet |
|---|---|---|
| 1 Registers and sequencer | Full register map, S0 table, datapath reset, manual mode, interrupt | Automatic acquisition states and timeouts |
| 2 Front end | Input-rate check, DC, IQ and AGC loops, 24-bit NCO, cubic Farrow | |
| 3 Time synchronizer | Guard correlator (Ng 32 and 64), guard detection, timing, fractional CFO, framing, slips | Acquisition control |
| 4 FFT engine | Radix-4 DIF, one butterfly per clock, block floating point, three buffers, probe, drain, overrun rule | CIR slot |
| 5 Pilot generator | r_k table, cell classes, two class streams, S0 reads, CP list | |
| 6 Acquisition | Probe pass, preamble vote, release with descriptor | Integer CFO search |
| 7 Tracking loops | CPE per symbol | Carrier and clock loops, slips |
| 8 Channel estimator | Frequency-only mode with segment ends, noise variance | Two-dimensional mode |
| 9 Equalizer | Reciprocal, zero-forcing cell, weight | |
| 10 Measurement | | MER, echo profile, ingress flags |
| 11 Cell formatter | Cell selection, tags, elastic buffer, AXI4-Stream output register | |

The specification is `doc/interface.rst` (ports, cell stream, resets, registers and the
bit-true datapath). The C register header is `include/cpd_regs.h`.

## Use

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy, SciPy and
docutils, and the OpenROAD flow for synthesis.

| Command | What it does |
|---|---|
| `make ci` | The CI run: lint, elab, test and mutants |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration with checks for latches, loops and undriven or multiply driven nets |
| `make test` | Model self-test, unit tests and top-level tests |
| `make mutants` | One-line RTL faults from `dv/mutants.tsv`, each run on a copy |
| `make synth` | Synthesis and timing in the OpenROAD flow (outside CI) |

A single test runs with `python3 dv/run_tests.py <name regex>`. Tests listed in
`dv/known_issues.list` run and are reported but do not fail the run.

## Measured results

The figures below were printed by `make test` on the committed design. The clean cases are
8 MHz, 4096-QAM, manual mode at known timing and offset, compared with the bit-true reference
model cell by cell and with the transmitted cells for MER.

| Figure | Value | Target | Test |
|---|---|---|---|
| Clean MER, GI 1/64 | 55.1 dB | at least 45 dB | `top_clean_gi64` |
| Clean MER, GI 1/128 | 55.8 dB | at least 45 dB | `top_clean_gi128` |
| Clean MER, window start on the pilot grid, no back-off | 50.9 / 52.2 dB | at least 45 dB | `top_clean_gi64_backoff0`, `top_clean_gi128_backoff0` |
| Ready low on 80% of cycles | no loss, bit-exact, 55.1 dB | no lost sample | `top_ready20` |
| Ready low for one symbol period | no loss, bit-exact | no loss | `top_ready_low_symbol` |
| First data cell after reset release (manual mode) | 1.24 symbols | within 24 symbols | `top_clean_gi64` |
| FFT SQNR against NumPy, worst case (tone between bins) | 68.9 dB | at least 60 dB | `fft_tone` |
| FFT SQNR, random / impulse / full scale / low level | 79.5 / 86.3 / 81.9 / 77.9 dB | at least 60 dB | `fft_*` |
| FFT transform, last sample to done | 6,195 clocks | 6,144 plus pipeline | `fftu_basic` |
| Farrow interpolation error over the span, 8 / 6 MHz | -64.4 / -69.1 dB | at most -55 dB | `fe_farrow_8m`, `fe_farrow_6m` |
| NCO spurs | -99.2 dBc | at most -80 dBc | `fe_nco_spur` |
| Frequency interpolation error, flat channel | -62.7 dB | at most -52 dB | `est_flat_gi64` |
| Reciprocal error | -76.9 dB | at most -65 dB | `eq_random` |
| CPE error with a 30 dB ingress tone on a CP | 2.0 mturn | | `loop_ingress` |
| Peak elastic-buffer occupancy, ready low 80% | 2,774 of 4,096 | | `fmt_low80_random` |
| Mutants | 27 of 27 run killed, 2 proved equivalent by eqy, 1 waived | 30 rows, at most 2 waived | `make mutants` |

Not measured in this release: the MER target at 35 dB with offsets, drift and echo (needs the
tracking loops), the acquisition time in automatic mode, coverage, `make pnr` and the gate-level
run. `make synth` and `make formal` run outside CI; `doc/synthesis.rst` and `doc/formal.rst`
give what they showed and on which revision.

## Known issues

Every item below is a failing test, a missed target or a feature not yet built.

| Item | Reason |
|---|---|
| `top_ingress_cp96` fails | Weights are all 0: the ingress tone on CP 96 enters the CP-difference noise estimate that groups without a CP share. MER equals the model's 28.5 dB, because the frequency-only interpolator does not reject the tone either |
| `top_long_echo_gi128` fails | Weights sit 24 dB above the MER for an echo longer than the 1/128 guard, because the noise estimate does not see the estimation error |
| `top_wide_signal_weights` fails | Weights sit 16 dB below the MER when the CP sum is barely coherent, because the CPE wander between symbols enters the noise estimate |
| Timing not closed | `make synth` on an earlier revision showed slow-corner setup slack before placement of -11.2 ns (eq), -10.4 (est), -2.5 (ts), -0.8 (fe) and -0.15 (fft). The paths named there were re-pipelined afterwards and have not been re-measured. See `doc/synthesis.rst` |
| Size | That synthesis gave about 850,000 cells, 424,000 of them in the estimator, whose tables are logic and whose 4,800-bit noise table is in flops |
| SRAM area | Each 1024 x 36 FFT bank uses a 1024 x 64 macro |
| Estimator at GI 1/128 near the window edges | -25.9 dB interpolation error on the outer 300 carriers with a -10 dB echo (`est_edge_echo_gi128`), because the look-ahead line cannot hold the predictor's pilots |
| Tracking loops | Only the CPE is built. The carrier and clock loops and window slips are not, so the 35 dB target with offsets and drift is measured with the offsets set in the manual registers (`top_awgn35_offsets_echo`, 32.65 dB against the model's 32.66 dB) |
| Automatic acquisition | The sequencer stays in AGC outside manual mode. The integer-CFO search, the state timeouts and the acquisition-time target are not built |
| Two-dimensional estimation | Not built: `CTRL.EST_2D` is ignored, the emitted class stream is unused, and the preamble bypass and flush are missing |
| Measurement unit | Not built: the read windows answer PSLVERR and the filter class is 0 unless forced |
| FFT CIR slot | Not built |
| Manual mode and l | A wrong `MAN_LMOD` is held, not corrected, until the next preamble (`top_lmod_wrong_manual`) |
| Lint of the synthesis build | Checked by slang only. Verilator `-Wall` runs on the simulation build |
| Formal | `make formal` is outside CI. The tag check through the formatter is bounded at 14 clocks |
| Not run | Coverage, `make pnr` and the gate-level run from X |
