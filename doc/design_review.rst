=====================================
Coping-Demod design review findings
=====================================

.. sectnum::

Findings
--------

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases came from a later reading of the plan.
The T rows come from the same kind of review of later changes: the clock loop's zero, jumps
over two updates and the CPE with its own ramp removed, the estimator's timeline closing, CP
reference and two-sided outlier replacement, and the DC hold. The U rows come from the review
of the DC reports of the held pilot, the manual AGC gears with their dropped symbols, the
estimator's segment-end screen with its forced replacements and the clock loop's zero in the
hold updates of the settling update. The V rows come from the review of the hold terms kept
per symbol, the held pilot's place in the anchors and phase steps with the correction of its
data cell, the CPE's first passes in two-dimensional manual mode, the pilot drift paired by span
index and the forced replacement of continual pilots on the Dx grid.
Each finding below was worked through as a concrete case. The table gives the failing case,
its severity, the fix now in the design or the specification, and the test or run that covers
it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A preamble has no slot in the two-dimensional symbol buffer. At a frame end the three
       slots hold the last data symbols, which wait for the pilots of the next frame, so the
       preamble would overwrite one, stall the drain into an overrun, or leave out of order.
     - High
     - Preamble cells bypass the symbol buffer and leave ahead of the last three data symbols
       of the frame before them. The output merge moves whole symbols.
     - ``top_est2d_frame_one_preamble`` and ``top_est2d_frame_three_preambles`` check symbol
       order, counts and the flush count against the model with no overrun.
       ``cpd_est_hold_chk`` asserts the whole-symbol merge and the slot ownership.
   * - R2
     - With only one class stream, the cells leaving in two-dimensional mode (symbol l) would
       be classed with the pilot comb of the arriving symbol l+3, so pilots leave as data.
     - High
     - The pilot generator has a second class stream for the emitted symbol.
     - Both streams are checked in ``pilot_*`` tests. ``top_est2d_*`` are bit-exact with the
       model, and ``check_classes.py`` checks that no output cell of a two-dimensional test
       sits on a pilot or reserved position of its own symbol.
   * - R3
     - A one-sample window move makes the pilots of held symbols disagree with their cells,
       and the CPE absorbs the mean of the ramp.
     - High
     - The estimator's input derotates every cell by the window-offset ramp and the CPE, and
       the CPE is measured after that ramp. The timing reference resets at a flush.
     - ``est_derotate`` and ``est_cpe_step`` cover the derotator. ``top_auto_slip_drop`` and
       ``top_auto_slip_repeat`` slip the window in automatic frequency-only mode, bit-exact with
       the model. The carrier loop refers the CPE to the window of the last slope update, so
       a slip moves no CPE. ``top_est2d_auto_slip`` is bit-exact with the model in
       two-dimensional mode, but the fractional position step that takes its input slip out
       does not reach the window offset, so the symbols around it miss the MER bound and it
       is listed as a known issue.
   * - R4
     - With a signal wider than the window, the 192 span-margin cells are inside KMIN to KMAX
       and would leave as data.
     - High
     - A MARGIN class decided first, dropped by the formatter.
     - ``top_wide_signal``: data cells per symbol equal the model's count.
   * - R5
     - A soft reset with a beat presented and TREADY low would drop TVALID.
     - High
     - The output register is outside the datapath reset and holds its beat until taken.
     - ``top_soft_reset`` and ``fmt_soft_reset`` with the stream assertions bound.
   * - R6
     - S0 is undefined after reset, and a load can overtake the generator within a symbol.
     - High
     - The reserved-cell enable resets to 0 and is latched per symbol. S0 writes are refused
       while it is set.
     - ``top_s0_unloaded``, ``top_s0_write_enabled``, ``regs_*`` PSLVERR tests. The
       gate-level run from X does not exist yet.
   * - R7
     - After a dropped preamble, counting gives the wrong l mod Dy while the CPs keep lock.
     - High
     - Unit 6 measures the scattered-pilot phase again after every gap and at lock.
     - ``acq_drop_restart`` checks the measurement after a drop or gap in unit 6.
       ``top_auto_overrun_preamble``, ``top_auto_overrun_data`` and
       ``top_est2d_auto_overrun`` force the overruns at the top level, bit-exact with the
       model.
   * - R8
     - Held symbols have no defined end at a lock loss or an overrun.
     - High
     - A flush emits the held symbols with the pilots already received, counts them and
       restarts time interpolation. A lock loss flushes before reacquisition.
     - ``top_est2d_auto_overrun`` (flush count and model agreement), ``top_est2d_short_frame``
       (a break soon after a restart, frequency-only fallback) and ``top_est2d_auto_lock_loss``
       (flush at the restart, bit-exact with the model; the symbols framed in the gap are
       dropped for their correlation ratio, and every symbol after the relock reaches 50.05
       dB).
   * - R9
     - The acquisition budget was undercounted.
     - Medium
     - The budget is about 20 symbols against the target of 24.
     - ``top_auto_first_cell`` (100 ppm, 50 carriers, reset in mid-symbol, a preamble during the
       fill) gives its first valid cell after 23.95 symbols. Symbols are released from the
       FILL entry, so the clean automatic cases give their first cell after 13.2 to 13.9
       symbols.
   * - R10
     - The first weights came from a reset value because the pilot residual needs nine
       symbols.
     - Medium
     - The noise variance is seeded from CP residuals between consecutive symbols.
     - In frequency-only mode the first two data symbols after a restart leave with weight 0
       until the variance is measured, which the specification states. ``est_exponent`` and
       ``est_cpe_step`` check the variance across symbols, and ``top_clean_*`` check the weights of
       later symbols against their MER. In two-dimensional mode ``top_est2d_clean_*`` and
       ``top_est2d_awgn35_echo`` check the weights of every symbol against its MER.
   * - R11
     - Filters reach past the span ends.
     - Medium
     - The span ends are segment ends with one-sided filters, and the look-ahead is as deep as
       the longest filter.
     - ``est_*`` tests on the outer 300 carriers in frequency-only mode.
       ``top_est2d_outer_echo_gi128`` and ``top_fo_outer_echo_gi128`` measure the outer 300
       carriers at GI 1/128 with a -10 dB echo in both modes (38.1 and 22.7 dB).
   * - S1
     - Each instance mixes its own window to 0 Hz, so a window centred on k_c sees a phase
       step of k_c·Ng/4096 turns per symbol. The carrier loop would take it for a frequency
       error and pull the window up to a quarter carrier off.
     - High
     - The carrier loop integrates the CPE less the expected step. Cells are still derotated
       by the full CPE. The model builds test windows by mixing down a wideband signal.
     - ``top_auto_window_0`` to ``top_auto_window_3`` lock four adjacent windows of one
       wideband signal, at 51.3, 51.6, 52.9 and 52.1 dB. Windows 1 and 2 acquire one sample
       late and need the estimator's back-off in the input derotation.
   * - S2
     - A data symbol misjudged as a preamble (or a missed preamble) shifts l while the
       sequence has no gap, so the scattered-pilot comb is wrong until the next preamble.
     - High
     - l mod Dy is checked on every data symbol during the probe pass. A mismatch confirmed on
       two symbols corrects l and flushes, in automatic mode.
     - ``acq_sp_wrong_l_gi64``, ``acq_sp_wrong_l_gi128``, ``acq_sp_missed_preamble``,
       ``acq_sp_ingress`` and ``acq_sp_noise`` in automatic mode, ``acq_sp_manual`` for the manual
       mode, where l is held at its register value. At most two data symbols are damaged.
   * - S3
     - A flush soon after a restart in two-dimensional mode finds pilots on only one grid
       carrier in four.
     - High
     - With fewer than four consecutive data symbols since the restart, a flushed symbol is
       estimated from its own pilots with the frequency-only filters.
     - ``top_est2d_short_frame`` flushes a timeline of two symbols with the frequency-only
       filters, bit-exact with the model.
   * - S4
     - Software clears the reserved-cell enable and rewrites S0 while released symbols with
       the enable latched are still classed from the table.
     - High
     - S0 writes are accepted only while the enable is 0 and the datapath is in reset.
       STATUS.S0_FREE shows it.
     - ``regs_errors`` (S0 write while running and while enabled) and ``top_s0_write_enabled``.
   * - S5
     - A one-sample window slip moves the CPE by the ramp at the continual pilots' centroid
       (5,225 units at WINDOW_START 17540). The carrier loop and the frequency lock detector
       take it as phase error, the NCO word jumps and lock is lost.
     - High
     - The pilots of each pass are rotated by the slips made since the last update with a
       valid slope and then by the ramp of their own framed slope, so the CPE is the phase of
       the window's centre bin, which a slip leaves unchanged.
     - ``loop_*`` unit tests against an independent model. ``top_auto_window_2`` no longer
       loses lock.
   * - S6
     - The clock loop integrates each symbol's drift at gain 1, so a one-sample timing jump
       of the signal becomes a false rate of about 38 ppm.
     - Medium
     - While the clock loop is locked, an update whose drift exceeds 852 units is a jump,
       and so is the next update with a valid slope. Each takes out what its window sees
       with a Farrow position step and no slip, and the rate integrator is left alone. The
       CPE is taken with the ramp of its own slope removed, so a step moves no phase.
     - ``loop_track_jump``, ``loop_track_jump_6m`` and ``loop_track_jump_split``.
       ``top_auto_slip_drop`` and ``top_auto_slip_repeat`` reach 52.9 and 52.7 dB (29.6 dB
       before), ``top_auto_jump_small`` 49.6 dB without a lock loss, and
       ``top_auto_slip_guard_cp`` and ``top_auto_slip_useful`` keep the phase bound and every
       symbol after the slip at 55.2 and 55.1 dB or more.
   * - S7
     - A signal lost, or a timing jump, makes every symbol vote preamble, and lock detectors
       that skip preambles never report the loss.
     - High
     - The timing detector judges preambles by their correlation ratio, and a run of more than
       16 released preambles is a frame error.
     - ``lock_detect`` in unit 10. A symbol whose correlation ratio is below the guard
       threshold is dropped and never reaches the output. ``top_auto_timing_jump`` passes
       (LOCK_LOST, relock, 54.56 dB) and ``top_auto_short_gap`` drops the two symbols of its
       gap as the model. ``top_auto_signal_gap``, ``top_est2d_auto_lock_loss`` and
       ``top_auto_relock_noise`` hold every symbol after the relock to 45 dB (worst symbols 53.35,
       50.05 and 54.11 dB).
   * - S8
     - The guard decision acquires GI 1/128 on a GI 1/64 signal at 100 ppm, because the
       Ng 32 peaks of consecutive windows stay within the closeness rule.
     - High
     - An Ng = 32 result is shadowed, and not acquired, when the Ng = 64 result of nearly the
       same samples reaches three quarters of its ratio (time synchronizer, guard decision).
     - ``ts_corr_g64_shadow`` and ``ts_auto_g64_shadow`` fail without the rule. The 100 ppm
       top-level cases acquire GI 1/64 and lock.
   * - S9
     - The clock loop's slope is unambiguous within about 1.2 samples, and the window drifts
       about 3 samples at 100 ppm before the loops close.
     - High
     - A coarse timing from adjacent pilots walks the window to the signal before the clock
       loop takes its reference, by up to eight samples at one boundary. The pull-in timeout
       rises to 32 boundaries.
     - ``loop_track_ppm_late_close``, ``loop_track_walk_*``. The top-level 100 ppm cases lock
       and meet the first-cell target, and are listed as known issues for their MER
       against the floating-point model.
   * - T1
     - A signal held about half a sample off the grid, which the clock loop's zero allows,
       then slips by one input sample in the same direction. The windows of the slipped
       symbol and the next sit a whole sample from the signal, where the first-order ramp
       removal of the CPE leaves about 1,300 units, so the frequency detector judges
       abs(e) above the 1,024 of the phase bound on some windows.
     - High
     - Every pilot is rotated back by the ramp of the pass's framed slope on its own bin
       before the CPE sum, with the slope's turn taken from the coarse timing. The sum stays
       coherent over the slope's range of about 1.2 samples, so the held delay plus one input
       sample lies inside it. The frequency detector judges these symbols as before.
     - ``top_auto_slip_held_late`` and ``top_auto_slip_held_early`` hold 0.49 sample and
       slip 89 input samples into the guard of sent symbol 22, with the pilot centroid
       277 bins off. The ``loop_track_held_jump_*`` unit tests cover both directions, GI
       1/128, the 6 MHz mode and a second window, with CPE steps of at most 78 units.
   * - T2
     - In frequency-only mode an ingress tone 10 dB below a data cell on a scattered pilot
       that is not a CP stays below the outlier rule, and its grid residual is replaced by
       the CP reference, which also caps the group state. The cells on that carrier then
       carry weights about 25 dB above their own signal-to-noise ratio.
     - Medium
     - A grid pilot that meets the first bound of the outlier rule but not the second is
       marked as standing out. Its grid residual is neither replaced by the CP reference nor
       used to cap its group state, so the group's noise variance includes the tone. In the
       symbols with the pilot on the grid, every cell whose filter holds the pilot adds the
       spread term, its largest coefficient on the pilot squared times the level of the
       pilot's prediction error, and the residuals whose windows hold the pilot are left out
       of the noise states.
     - ``est_outlier_sp_tone``, ``top_fo_weights_ingress_sp`` (median weight of the tone's
       group within 2.10 dB of its MER, 33.43 dB before the mark) and
       ``top_fo_weights_ingress_sp_neighbours`` (groups beside the tone within 4.11 dB,
       29.95 dB before the spread term), with the GI 1/128 and group-top variants at 4.96 and
       8.52 dB.
   * - T3
     - The estimator section gives a look-ahead bound of 8·P + P cells that grows by 2·P next
       to a replaced pilot, 1,056 cells at P = 96 against a line of 1,024.
     - Medium
     - The line stops its input when it is nearly full. Whether the stated bound is reached,
       or the wait is at most 10·P as the outlier unit test measures, is not settled.
       Listed as a known issue.
     - ``est_outlier_tone_gi128`` reaches a wait of 10·P with random ``valid`` and
       ``ready``. No test at 11·P.
   * - T4
     - At an NCO offset of exactly half a carrier two carriers lie equally near 0 Hz. The DC
       hold judges only one of them, so a returning pilot on the other (for example 6336 at
       GI 1/128 with the word -1024) is followed by the loop by about a third.
     - Medium
     - The hold judges both carriers less than one carrier from 0 Hz, which at an offset of
       exactly half a carrier are the two carriers either side of it.
     - ``fe_dc_hold_half``, ``fe_dc_hold_half_neg``, ``top_dc_half_carrier_up`` and
       ``top_dc_half_carrier_down`` (56.72 and 56.92 dB, 39.62 and 38.51 dB before).
   * - T5
     - In the 6 MHz mode the DC hold's offset term of a negative NCO word read as unsigned
       names a carrier about 42.7 carriers away.
     - Low
     - The front-end section states that the word is read as a signed value, as the front
       end does.
     - ``fe_dc_hold_offset_6m`` uses a positive word only.
   * - U1
     - Manual, GI 1/64, WINDOW_START 5208 (continual pilot 6912 at tuner 0 Hz), tuner DC of
       (6, -2) LSBs, FE_DC 0 and a notch from 6712 to 6899. In the symbols with l mod 4 = 0
       the held pilot is the first grid pilot of the segment above the notch (entry 8), and in
       two-dimensional mode the second (entry 9), where the outlier rule replaces no pilot.
       It is neither replaced nor reported, so D stays at its preset and the DC enters the
       estimate. With the notch ending at 6911 the held carrier is the segment's edge pilot,
       which anchors the virtual points of its side in every symbol and is never replaced. A
       held pilot in a segment with R <= 2, or one that only the screen replaces, is not
       reported either.
     - High
     - The held pilot is replaced and reported at every entry of its segment and in segments
       of any length, in both modes (channel estimator, Held pilot). It never anchors a side
       and is left out of the phase-step pairs (Grid sequence), and a held edge pilot is
       reported as a continual pilot. A segment whose slopes the held pilot would have to
       give sends no report.
     - ``top_dc_held_notch_first`` and ``top_dc_held_notch_first_2d`` pass, bit-exact, with
       every data symbol at 54.83 and 55.40 dB or more. ``top_dc_held_notch_edge`` (edge pilot
       above the notch), ``top_reset_dc_notch_above_gi64`` (below it),
       ``top_dc_held_notch_edge_2d`` and ``top_dc_held_notch_edge_gi128`` pass, bit-exact,
       at 55.50, 54.76, 54.90 and 56.02 dB or more, with FE_DC_STAT within 2 of 8 times the
       tuner DC (it ended at (-65, -10) against (48, -16) before).
   * - U2
     - The hold follows the word in use, but the loop takes ``dc.held`` and
       ``dc.held_carrier`` when a beat arrives and the estimator section when the core starts
       a data symbol, both after the word of the next boundary applies, whereas the model
       takes the word of the symbol's own last useful sample. Automatic, WINDOW_START 27576,
       signal 0.431 carrier low: the carrier loop's word moves between -883, which holds
       continual pilot 29280 on the window centre, and -882, which does not, seven times in
       36 symbols. Symbol 13 is framed with -882 and passed after -883 has applied, so its
       pass leaves out a pilot that the model keeps. In ``top_dc_pilot_auto_2d_restart`` the
       second and third symbols of the restart flush start in the core after the front end
       has restarted with word 0, which puts carrier 6915, off the grid, at 0 Hz, and still
       match the model, so the estimator does not do what its section says either. The
       flushed symbol 24 also reports after the restart, and its ratio waits in the new run's
       store with σ = 24 until the new run's own symbol 24 reports with the same σ. The model
       keeps only the newer one, and the section says neither which ratio is kept nor that an
       old-run ratio is dropped.
     - Medium
     - A report is taken only for a symbol framed in the current run, so the old run's
       reports are dropped at a restart. The front end sends the hold terms of each symbol's
       own window when the next boundary is reported. The estimator keeps them in a table of
       16 entries by sequence number, copies a data symbol's entry into a queue of four when
       its first cell arrives and takes the head when the symbol starts, so no preamble
       count between a symbol and its emission can lose them. Only the datapath reset
       clears table and queue (front-end datapath, Hold terms of a symbol, and channel
       estimator, Held pilot). The loop's pass still takes the live hold when a beat
       arrives.
     - ``top_dc_hold_toggle_auto`` (50.40 dB) and ``top_dc_restart_auto`` (48.72 dB) pass,
       bit-exact. ``top_dc_restart_auto_2d`` is bit-exact with every counted symbol at
       49.67 dB or more, but stays listed because FE_DC_STAT ends at (30, 11) against
       (32, 8) after the 21 data symbols of the new run, as in the model.
   * - U3
     - The pilot drift pairs the slots of a pass with those of its frame in arrival order. When
       the hold starts or ends between the frame update and the next pass (WINDOW_START 312,
       words -883 and -882, continual pilot 2016 on the window centre), every slot above the
       held pilot meets its neighbour's frame value. With a held delay of 0.5 sample and an
       echo of -10 dB at 5 samples, ρ_p reads 1,825 or -1,265 for a drift of 293 (0.01
       sample), beyond the jump bound of 852. A locked clock loop then takes two jump updates,
       and an unlocked one adds about 1,500 LSBs (2.8 ppm) to the step correction.
     - Medium
     - The drift pairs each beat with the frame slot of the same span index among the three
       nearest, and the consistency test of the CPE pairs its beats with the previous pass
       in the same way (tracking loop, Pilot drift and Common phase error).
     - ``loop_track_held_start`` and ``loop_track_held_toggle`` pass, bit-exact, with no
       jump update and rate errors of 0.61 and 0.46 ppm (2 and 28 jump updates and 1.92 ppm
       before). Five further hold tests on either half of the span pass with no jump update
       (0.15 to 0.71 ppm), and ``loop_ingress_held`` matches the model on every pass.
       ``dv/model/analysis/held_drift.py`` prints ρ_p for both changes on three channels.
   * - U4
     - Two-dimensional mode, manual, WINDOW_START 5208, tuner DC of (6, -2) LSBs, nine data
       symbols, a preamble of four symbols and 15 data symbols. Data symbol 8 carries the held
       pilot and is emitted on the arrival of symbol 15, whose drain starts after b_16, the
       boundary at which its ratio applies, so the front end drops the report as late and
       ``cpd_fe_dc_chk`` finds a lost report. The model makes the report before b_16 and
       applies it, and with five or more preamble symbols both drop it. M also follows the
       preamble pilot on 6912, so the ratio applied at b_12 steps with M - D of -10 in I, where
       the same case without the preamble has -82.
     - Medium
     - In two-dimensional mode a ratio measured before the last step taken is dropped, and a
       report that comes after the boundary at which it applies is dropped by rule, in the
       design and the model alike (front-end datapath, DC reports).
     - ``top_dc_pilot_2d_preamble4`` passes, bit-exact, every data symbol 54.91 dB or more
       and FE_DC_STAT within 2 LSB (``cpd_fe_dc_chk`` stopped the run at 7.74 ms before).
   * - U5
     - In two-dimensional automatic mode the lock is lost over a gap after the first drained
       symbols (``top_dc_pilot_auto_2d_restart``, gap from 30% into sent symbol 30). The
       model looks up the delay spread by sequence number (the spread of an echo period
       applies from data symbol m + 1 on), but the new run numbers its symbols from 0 again,
       so its symbols 9 to 15 find no evaluation of their own and take class 0. The design
       takes the spread reported when the first cell is accepted and keeps class 3 from the
       old run.
     - Medium
     - A restart keeps the measured spread, and an echo period applies from the next
       unflushed data symbol that the core starts, in start order, not by sequence number
       (channel estimator, Filter class). The design already did this, and the model follows.
     - ``top_dc_pilot_auto_2d_restart`` passes, bit-exact, every data symbol 51.34 dB or
       more (22,819 beats of the second run differed before).
   * - U6
     - Manual, two-dimensional mode, register reset values, input RMS of 256 LSBs, MAN_TIMING
       62, and a frame that starts with the run, so symbol 0 is a preamble. The first block is
       not settled, and the gears run over outputs 1024 to 5120, mostly the preamble, whose
       power lies 0.39 dB below that of a data symbol here. Symbols 0 and 1 are dropped, but
       symbol 2 starts with a gain 4.6% above that of the same frame without the preamble,
       and AGC_SHIFT takes it out by 0.5 to 0.65% per symbol. The time interpolation then
       mixes pilots of symbols with different gains. In frequency-only mode every symbol is
       estimated from its own pilots, and a frame of the same form reaches 49.89 dB on symbol
       2.
     - Medium
     - None yet. The gears would have to end on data symbols, or the drop rule would have to
       cover the settling at AGC_SHIFT in two-dimensional mode, which changes the AGC and
       drop-rule sections.
     - ``top_reset_agc_manual_2d_preamble``, listed as a known issue and bit-exact with the
       model: symbols 2 and 3 reach 40.38 and 44.64 dB against 45 dB, and every later
       symbol 49.51 dB or more.
   * - V1
     - Two-dimensional mode with a held carrier. The last data symbol σ of a frame is followed
       by 13 preamble symbols, which the frame detector accepts up to a run of 16, and the data
       symbols σ + 14 to σ + 16. σ is emitted on the arrival of σ + 16, and the preambles keep
       the estimator's input from idling, so no idle flush comes first. σ + 16 arrives after
       the boundary of σ + 17 has been reported, where the front end has written entry
       σ mod 16 with the terms of σ + 16. The core then treats σ as if no carrier were held,
       so its held pilot enters the estimate and no report is sent, whereas the model gives
       every data symbol the terms of its own window.
     - Medium
     - The estimator copies the entry of a data symbol into a queue of four when the symbol's
       first cell arrives, within about a symbol period of the write, and the core takes the
       head of the queue when it starts a data symbol (channel estimator, Held pilot). The
       terms then do not depend on the number of preambles.
     - ``top_dc_pilot_2d_preamble13`` passes, bit-exact with the model, every data symbol
       55.20 dB or more.
   * - V2
     - Manual, frequency-only, GI 1/64, WINDOW_START 5256 (centre 6960 held, its scattered pilot
       in the symbols with l mod 4 = 0), tuner DC of (6, -2) LSBs, frames of six data symbols
       and a preamble of one, the run starting on the fifth data symbol of a frame. Reports come
       from symbols 0, 3, 7, 10, 14 and so on, because l restarts after each preamble. The
       front end applies entry 0 at boundary 4 and drops entry 3 as measured before that step,
       and later steps fall at boundaries 11 and 18, also on symbols without a report. The core
       corrected the held data cells of symbols 4 to 6 by the report of symbol 3, that is by
       nearly the whole DC after the first entry has removed about 87% of it, and only doubled
       their noise value. In two-dimensional mode, with its lead of eight symbols, an entry
       can step two reports after its own, so a test of the report before the kept one alone
       passes a report that keeps about 98% of the DC.
     - Medium
     - A report is used only while it is current, that is while no report sent less than L
       symbols before it has its apply point after it and at or before the cell's symbol, and
       a held data cell is erased otherwise (channel estimator, Held data cell).
     - ``top_reset_dc_frames6_gi64`` and ``top_reset_dc_frames6_2d_gi64``, listed as known
       issues, are bit-exact with the model, with the weights on 6960 equal to the model's.
       The held data cells read 7.92 to 8.06 dB and 1.61 to 1.65 dB in frequency-only mode
       and -1.30 dB in two-dimensional mode against 45 dB, with weights of 209 to 228.
   * - V3
     - Automatic, frequency-only, 50-carrier offset and 100 ppm, a window whose carrier at
       bin -50 is held, tuner DC of (8, 8) LSBs at an input RMS of 512. The held data cell
       correction steps the DC by U per symbol, taken from the NCO word alone, but with a Farrow
       step of 2·(1 + 10^-4) the DC advances 333 units more per symbol against the bins. The
       cell three symbols after a report is corrected 1,000 units off and keeps 9.6% of the DC,
       about 18 dB below the cell, with a weight near that of its symbol. A position step of
       one elementary sample between the report and the cell adds 800 units.
     - Low
     - None yet. U can be formed with the step in use, or the cell erased when the held bin is
       far from the centre and the report is more than one symbol old.
     - ``top_reset_dc_far_ppm_auto`` (carrier 6960 held at bin -50), listed as a known issue,
       is bit-exact with the model. The held data cells read 35.04 to 37.52 dB against 45 dB
       in sent symbols 32 to 34 and 40 to 46, and every symbol reaches 48.93 dB or more over
       its valid cells.
   * - V4
     - Manual, two-dimensional mode, input RMS 512 so that no gear runs, and a frame that starts
       with the run, so symbol 0 is a preamble. An ingress tone on continual pilot 96 is kept by
       the power rule. A pass released as a preamble is not a previous pass, so symbol 1, the
       first data symbol, is compared with nothing. Its CPE carries up to 11 milliturns of the
       tone, which the time interpolation mixes into the first four data symbols. Taken as a
       data pass, the preamble would leave the test off in the same way. A longer preamble at
       the start puts the first data symbol in the same place.
     - Medium
     - In manual mode the screen of a manual pass (row U7) leaves the tone out of the first
       data symbol's pass without a previous pass. Automatic mode has no mend yet.
     - ``top_meas_ingress_replaced_start_2d`` passes bit-exact with the model, every symbol
       outside the tone's group within 0.02 dB of the case without the tone.
       ``loop_track_preamble_first_tone`` (automatic) stays listed as a known issue.
   * - V5
     - The pilot drift pairs beats by span index, but the consistency test of the CPE still
       gives beat j a change only when s_j = s'_j at the same slot. Automatic, two-dimensional,
       WINDOW_START 312 with the hold of continual pilot 2016 starting and ending seven times in
       36 symbols (words -883 and -882) and a tone of 1.5 times the pilot amplitude on continual
       pilot 2424. In every pass after a change of the hold, no beat above the held carrier has
       a change, so the tone is not left out and the CPE moves by up to 8 milliturns against
       the passes around it, which reaches every carrier through the time interpolation.
     - Medium
     - The consistency test pairs beats by span index as the drift does, with the lowest of
       the slots j - 1, j and j + 1 of the previous pass (tracking loop datapath, Common phase
       error).
     - ``loop_track_held_toggle_tone``, listed as a known issue, is bit-exact with the
       model. The largest CPE step is 664 (649 with the tone alone and 78 with the hold
       alone), with 4 jump updates and 2.18 ppm.
   * - V6
     - Two-dimensional mode, GI 1/64. A replacement reads a later entry that is itself
       replaced without the tests as formed. Continual pilots 780 and 804 of every block lie
       two entries apart on the Dx grid, and the replacement of 780 weighs entry 804 by 0.11,
       so a tone 10 dB above a data cell on 804 puts up to 0.15 of the channel (-16.5 dB) into
       the entry of 780 and the filter. At WINDOW_START 2472 the held carrier 4176 lies one
       entry below continual pilot 4188, weighed by 0.53, so the held pilot's V, its DC report
       and the cells around it carry up to 0.7 of the channel's amplitude. At GI 1/128 and
       WINDOW_START 1752 the held carrier 3456 lies two entries below continual pilot 96 of the
       second block (3504), so a tone on that pilot reaches the held pilot's V with 0.11. The
       weights are those of the replacement rows as the estimator section defines them.
     - Medium
     - A replacement whose entry j + 1 or j + 2 is replaced without the tests takes a row that
       leaves that entry out: two rows of class 0 (18 generated entries), rotated to the
       symbol's class at its start, or the coefficients of the prediction U when both are
       replaced. The held pilot's replacement is not reported when entry j + 1 or j + 2 is
       replaced by the tests, which V still reads as formed (channel estimator, Pilot outliers
       and Held pilot).
     - ``est_core_tone_cp804`` (classes 0, 1 and 3), ``est_core_tone_held``,
       ``est_core_tone_held_between`` and ``est_outlier_tone_held`` pass, bit-exact with the
       model, with the cells outside the tone's group within 0.00 dB of the run without the
       tone and the tone's part of each report sent at -25.1 dB against a pilot's noise or
       less. ``top_meas_ingress_replaced_cp804_2d`` and ``_held3456_2d_gi128`` keep data
       symbols 4 and later within 0.07 and 0.19 dB of the cases without the tone and are
       listed for symbols 0 to 3 (row U7), and ``_held4176_2d`` for a window that reads 17.44
       to 33.05 dB without the tone. ``est_outlier_tone_held_late``, listed as a known issue,
       reads 19.13 dB, because a replacement still reads a later entry that the tests
       replace.
   * - V7
     - A continual pilot in a span margin is never replaced without the tests, because every
       margin cell has the class ``CLS_MARGIN`` and the rule takes cells of class ``CLS_CP``.
       With a signal wider than the window and WINDOW_START 3558, continual pilot 3504 (pilot 96
       of the second block) lies at span cell 42 on the Dx grid, and a tone on it reaches the
       outer window carriers through the filter, as in the case that the rule was made for.
     - Medium
     - A live margin cell on the grid whose carrier is a continual pilot is a continual pilot
       on the grid for the outlier rule and for the anchors and phase steps. The estimator
       takes the carrier's position in its block from its own remainder of k0 (channel
       estimator, Two-dimensional grid).
     - ``est_core_tone_margin`` passes, bit-exact, with the window cells within 0.00 dB of
       the run without the tone at a tone of 0.43 of the pilot.
       ``top_meas_ingress_replaced_margin3504_2d`` is bit-exact, flags nothing and keeps every
       symbol within 0.05 dB of the case without the tone. It is listed as a known issue
       because its check expects a flag on the margin carrier.
   * - V8
     - A continual pilot replaced without the tests stays in the phase-step pairs of its
       segment, whereas the held pilot is left out of them. In two-dimensional mode at GI 1/64
       a notch ending 6 carriers below continual pilot 96 makes it the first grid pilot of the
       segment above, next to the edge pilot that anchors the side. A half-cancelled tone of
       0.4 of the pilot stays below the second bound of the screen. It enters only the pair of
       pilots 1 and 2 (a pilot inside the five enters two pairs whose errors cancel in the
       angle), which turns the left phase step by up to about 6 degrees and the eighth left
       virtual point by about 46 degrees. The pilot's own replacement and the cells next to
       the notch read those points.
     - Medium
     - The held pilot and, at P = Dx, every continual pilot on the grid are excluded from the
       anchors and phase-step pairs in the same way (channel estimator, Grid sequence).
     - ``est_core_tone_notch`` and ``est_core_twopath_gi64`` pass, bit-exact, the first
       with the cells within 0.00 dB of the run without the tone.
       ``top_meas_ingress_replaced_notch96_2d``, listed as a known issue, is bit-exact.
       Symbols outside the tone's group move by up to 35.58 dB, where the CPE of each data
       symbol lies up to about 56 degrees from that of the case without the tone, and that
       case reads 23.34 dB against 34.87 dB in the float receiver.
   * - V9
     - The two-dimensional table of the estimator section gives a look-ahead of at most 10·P
       cells (120 at P = 12). A cell whose last tap is a replaced entry leaves only once entry
       j + 2 has been formed, so next to a replaced pilot the wait is 8·P + P + 2·P, 132 cells
       at P = 12 and 264 at P = 24. With every continual pilot on the Dx grid now replaced,
       this bound is reached in every symbol, and a check or gap figure taken from the table
       is short by P.
     - Low
     - The two-dimensional table gives 11·P next to a replaced entry, which the line of 1,024
       cells holds (channel estimator, Two-dimensional grid).
     - None against the bound. The unit tests print the peak fill of the line, 674 to 691
       cells at P = 12 and 919 to 939 at P = 24 in the two-dimensional core tests, which the
       output rate sets rather than the look-ahead.
   * - U7
     - Manual, two-dimensional mode, 35 dB, a tone 10 dB above a data cell on CP 96 at
       window carrier 3304 or 20, turning against the pilot from symbol to symbol. The
       consistency test has no previous pass for the first pass after the reset, so the CPE
       of data symbol 0 keeps the tone's pilot and lies about 2,700 units off the CPEs of the
       later symbols, and the time interpolation of data symbols 0 to 3 mixes it in. After a
       preamble the data symbol is compared with the preamble's pass, where almost every
       pair differs, so the test stays off there as well. A hold that starts or ends between
       two passes leaves every beat above the held carrier without a change.
     - High
     - A pass released as a preamble never serves as the previous pass, and the test pairs
       beats by span index (tracking loop, Common phase error). In manual mode every pass is
       also screened by the slopes of its own pilot pairs, which needs no previous pass, so the
       first pass leaves a kept tone's pilot out of the sum and its two pairs out of the coarse
       timing (tracking loop, Screen of a manual pass). No symbol is dropped, so the first data
       symbol keeps its DC report. Dropping it had mended the cells but cost
       ``top_dc_half_carrier_dc_2d`` (44.82 dB) and ``top_dc_pilot_2d_preamble4``.
     - Every CP 96 case passes bit-exact with the model, the fourteen two-dimensional ones
       with every symbol outside the tone's group within 0.04 dB of the case without the
       tone. The eleven that were listed pass, as do ``top_meas_ingress_replaced_start_2d``
       (row V4), ``top_dc_half_carrier_dc_2d`` and ``top_dc_pilot_2d_preamble4``. A model run
       of a frame with a preamble after eight data symbols keeps the symbols around it within
       0.2 dB (up to 20.9 dB before).
   * - U8
     - Manual mode, a window placed a few samples into the guard, so the ramp of the window
       leaves the sum of the continual pilots only about 20% coherent. Whenever the
       consistency test or the power rule changes the set of pilots in the sum, the CPE moves
       by up to 15 degrees (``top_meas_ingress_cp96_lo200_2d_late_p2_gi128``, a tone that
       starts at symbol 5), and the offsets against the case without the tone vary by about
       50 units from symbol to symbol, which the time interpolation turns into cell errors.
     - High
     - In manual mode the CPE is taken after the ramp of the coarse timing of the summed
       pilots, with the pairs of pilots that the test or the screen leaves out left out of
       the timing, and the timing is filtered over the passes that are not preambles
       (tracking loop, Ramp of a manual pass). A divider of three quotient bits per clock
       runs beside the coarse scan, so the CPE latency is 61 clocks against a
       ``CPE_WAIT`` of 64.
     - ``top_meas_ingress_cp96_lo200_2d_late_p2_gi128`` (34.55 dB, every symbol within 0.02 dB
       of the case without the tone), ``_hi300_2d_p3`` (34.57 dB against 34.87 dB in the float
       receiver), ``_mid1004_2d_late_p5_gi64`` at window 9316, ``top_est2d_notch_gi128``
       (52.83 dB) and the clean windows 7212 and 9316 (``top_est2d_clean_w*``, 52.24 dB or more,
       every symbol 49.72 dB or more) pass bit-exact with the model. Without the filter a step of the timing at
       a pilot centroid 231 bins off the centre moved the CPE of ``loop_manual_guard_first``
       by 69 LSB against a bound of 64, and with it the largest step is 30 LSB.
