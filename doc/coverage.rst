=====================================
Coping-Demod code and plan coverage
=====================================

.. sectnum::

Measurement
-----------

The simulations of ``make test`` are built with Verilator line and user coverage
(``--coverage-line --coverage-user``), so the suite runs once and its coverage comes with it.
Each test writes ``coverage.dat`` into its folder under ``build/tests``, and the run lists
every test with its result in ``build/coverage/run.tsv``. ``make coverage`` then merges the
data of that run with ``verilator_coverage`` into ``build/coverage/merged.dat`` and reports
it. It runs no simulation, so it must follow ``make test``, as it does in ``make ci``. A single
test is built with coverage by ``python3 dv/run_tests.py --coverage <name>``. Coverage builds
are kept apart from the plain ones in ``build/sim``.

Only files under ``rtl/`` count, and testbench and checker code is left out. Every instance of a
module folds onto the source of the module, so a line or branch is hit when any instance hit
it in any test. The unit of a file is its folder under ``rtl/``. The two figures are defined as
follows:

* Line coverage is the share of source lines, taken from the block ranges of the line points,
  that were executed at least once.
* Branch coverage is the share of decision arms that were taken at least once. An arm is an
  ``if``, ``else if``, ``else`` or ``case`` item, either side of an ``if`` without ``else``, or
  either side of a conditional operator.

``make coverage`` fails when total line or branch coverage is below 90 %, when a cover point of
the test plan (section 2) is not hit and not excluded, when an excluded cover point does not
exist, or when a test that passed left no coverage data. Tests listed as known issues still
contribute their coverage. A failed assertion would stop the simulation before it writes its
data, so coverage runs raise the error limit to 10,000. The simulation then runs to its end and
the test still fails on the printed error. A test that ends without data all the same (a crash,
a time-out or more errors than the limit) is reported as ``NO DATA`` and adds nothing.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage_exclusions.list`` holding its kind, its target and
its reason. The following table gives the three kinds.

========= ================== ====================================================================
Kind      Target             Effect
========= ================== ====================================================================
``file``  ``rtl/<path>``     The whole file is left out of lines and branches
``lines`` ``rtl/<path>:a-b`` Lines a to b of the file are left out of lines and branches
``cover`` Cover point name   The point may be missed, and the report shows the reason
========= ================== ====================================================================

The report prints every exclusion with its reason, and an excluded cover point that is hit
anyway is marked so that its exclusion can be removed.

Test-plan cover points
----------------------

The checker ``cpd_plan_chk`` is bound to ``cpd_top`` in the top-level testbench and holds one
``cover property`` per event that the requirements name. It observes the top ports, the
configuration interface at the register file, IRQ_STATUS, the loop and release interfaces, the
CIR slot, the read-window port and the formatter input. The unit testbenches do not contain it.
The following table defines each point.

=========================== ===========================================================================
Cover point                 Hit when
=========================== ===========================================================================
``c_state_idle`` to         The sequencer enters the state, counting the first clock after the hard
``c_state_locked``          reset as an entry (eight points)
``c_timeout``               IRQ_STATUS.TIMEOUT is set
``c_lock``                  IRQ_STATUS.LOCK is set
``c_lock_lost``             IRQ_STATUS.LOCK_LOST is set
``c_restart``               The sequencer restarts the datapath (``restart`` of the configuration
                            interface)
``c_int_cfo``               ``int_valid`` rises on the loop interface, so an integer offset is decided
``c_slip_late``             A window slip one sample later is requested
``c_slip_early``            A window slip one sample earlier is requested
``c_preamble_released``     A preamble symbol is released to the drain
``c_guard_1_64``            A symbol with guard 1/64 is released
``c_guard_1_128``           A symbol with guard 1/128 is released
``c_bandwidth_6m``          A symbol is released with CTRL.BW6 set
``c_flush``                 Any unit raises the FLUSH event
``c_fft_overrun``           Any unit raises the OVERRUN event
``c_cir_used``              The CIR slot hands a complete, not aborted, block to the measurement unit
``c_cir_skipped``           FFT_STAT counts a skipped CIR slot
``c_s0_write_refused``      An APB write to the S0 table ends with PSLVERR
``c_soft_reset_held_beat``  A soft reset is written while TVALID is high and TREADY low, in the access
                            clock or the clock after it
``c_window_read_in_update`` A read-window request meets the evaluation that rewrites that window (the
                            echo evaluation for the echo window, the MER evaluation otherwise)
``c_ready_low_symbol``      TREADY stays low for one whole symbol, 8·(4096 + Ng) clocks at 8 MHz and
                            32·(4096 + Ng)/3 rounded up at 6 MHz, with the guard in use
``c_notch_cell_dropped``    A cell of class NULL inside an enabled notch reaches the formatter
=========================== ===========================================================================

Report
------

``make coverage`` prints the number of tests with data, one ``NO DATA`` line per test without,
a table of lines and branches hit and counted per unit and in total, every exclusion with its
reason and one ``COVER`` line per plan point with its hit count or its exclusion. It ends with
the figures ``coverage_line_pct``, ``coverage_branch_pct`` and ``coverage_plan_points_hit``, one
``FAIL`` line per unmet rule and the closing line ``coverage PASS`` or ``coverage FAIL``.
