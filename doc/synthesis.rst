=========================
Coping-Demod synthesis
=========================

.. sectnum::

Flow
----

``make synth`` synthesizes the whole of ``cpd_top`` for IHP SG13G2 in the stock OpenROAD
flow and times the netlist at the slow and fast corners. The flow is used where it is
installed (``FLOW_HOME``) with the PDK under ``PDK_ROOT``, and every output is written
under ``build/syn/``. The run stops with a non-zero exit status when any step fails, and it
ends by printing the summary described in section 4. Synthesis takes about an hour, most of
it in the technology mapping of the estimator and the front end, and timing takes five to
seven minutes.

The sources are the files of ``rtl/cpd.f`` with the nested file lists expanded, plus
``rtl/common/cpd_ram_ihp.sv``. The define ``CPD_IHP_SRAM`` makes ``cpd_ram_sp`` map every
array over 4,096 bits to SRAM macros through ``cpd_ram_ihp``. The slang frontend reads the
design, and Yosys synthesizes it hierarchically. Every unit instantiated in ``cpd_top``
(``u_regs``, ``u_fe`` and so on) is kept as its own module, and every module below a unit is
flattened into it. The run fails if any of the twelve units (``u_regs``, ``u_fe``, ``u_ts``,
``u_fft``, ``u_pilot``, ``u_acq``, ``u_loop``, ``u_est``, ``u_eq``, ``u_meas``, ``u_fmt`` and
``u_lock``) has no cells in the netlist.

The frontend turns each case-statement table (twiddles, sines, filter coefficients,
reciprocal seeds) into a read-only memory, and the flow refuses any memory over 4,096 bits.
The tables are therefore mapped to logic before that check, which still applies to every
writable array. A writable array over the limit that bypasses the RAM wrapper stops the run.

The files in ``syn/`` are listed in the following table.

====================== ==============================================================
File                   Contents
====================== ==============================================================
``Makefile``           The ``synth``, ``pnr`` and ``clean`` targets
``config.mk``          Flow configuration: sources, define, frontend, macros, corners
``pnr.mk``             Layout configuration of one unit, on top of ``config.mk``
``pdn.tcl``            Power grid of the core and the SRAM macros
``pnr_check.tcl``      Routing, DRC, supply and slack checks of a finished layout
``constraint.sdc``     Clock and port constraints
``canonicalize.tcl``   Unit hierarchy and the mapping of tables to logic
``timing.tcl``         Fanout repair, timing, area and macro counts per unit
``elab.ys``            Elaboration checks of ``make elab`` (not part of synthesis)
====================== ==============================================================

Constraints
-----------

The block has one clock, ``clk``, and every port is timed against it. Each neighbour of the
block is assumed to be registered logic on the same clock, so each side of a port gets 30%
of the period for its own clock-to-output or setup and wire. The minimum delays are zero,
which checks hold against a neighbour placed right beside the port. ``rst_n`` and
``inst_id`` are timed as ordinary data inputs. ``rst_n`` drives only the hard reset of the
register file and the formatter, because the units take the datapath reset from a register
of the register file and the front end takes its chain reset from a register of its own.
The constraints are given in the following table.

========================== =================================== ============================
Constraint                 Value                               Ports
========================== =================================== ============================
Clock period               13.672 ns (512/7 MHz)               ``clk``
Maximum input delay        4.102 ns (30% of the period)        every input except ``clk``
Minimum input delay        0 ns                                every input except ``clk``
Maximum output delay       4.102 ns (30% of the period)        every output
Minimum output delay       0 ns                                every output
Input drive                ``sg13g2_buf_4``                    every input except ``clk``
Output load                6 fF                                every output
========================== =================================== ============================

The flow's ``CORNERS`` are ``slow`` (1.08 V, 125 °C) and ``fast`` (1.32 V, -40 °C for the
standard cells, -55 °C for the macros), and ``HOLD_SLACK_MARGIN`` is 0.2 ns for the later
stages. There is no timing exception.

Macros
------

The following table gives the SRAM macros that ``cpd_ram_ihp`` instantiated in the run of
section 5. Only the macros listed in ``config.mk`` are configured. A macro type that is not
listed has no LEF or Liberty in the flow, so the run fails when the netlist is loaded.

==================================== ========= =============================================
Macro                                Instances Arrays
==================================== ========= =============================================
``RM_IHPSG13_1P_1024x32_c2_bm_bist`` 18        FFT buffers (low 32 bits of 12 banks of
                                               1024 × 36), S0 table, MER sums
``RM_IHPSG13_1P_1024x8_c2_bm_bist``  12        FFT buffers (high 4 bits of each bank)
``RM_IHPSG13_1P_2048x64_c2_bm_bist`` 4         Formatter elastic buffer, MER sums
``RM_IHPSG13_1P_1024x64_c2_bm_bist`` 2         Estimator look-ahead line
``RM_IHPSG13_1P_1024x16_c2_bm_bist`` 2         MER counts
``RM_IHPSG13_1P_4096x16_c3_bm_bist`` 1         Correlator delay line (4096 × 16)
==================================== ========= =============================================

The read data of these macros is late. The clock-to-output delay at the slow corner is
about 7.3 ns for the 1024-word macros and 9.0 ns for the 2048 × 64 and 4096 × 16 macros
(2.7 ns and 3.3 ns at the fast corner), so macro read data must be registered after no more
than a few gates.

Timing
------

``timing.tcl`` runs in OpenROAD through the flow on the synthesized database. The netlist
has nets with over a thousand loads (counters and selects that drive table logic and wide
multipliers), which the flow only buffers after floorplan and which would dominate the
slack. The script therefore records the worst setup slack of the netlist as synthesized,
counts cells and area, and then buffers the high-fanout nets with ``repair_design``
without placement. The slack figures that follow are taken after that repair, with an
ideal clock and without wire parasitics.

These figures are an estimate in both directions. The missing wires make them optimistic.
The mapper leaves buffer chains after many gates (about half of all cells are buffers), and
the repair without placement leaves some nets with several hundred loads, which makes the
affected paths pessimistic. A path whose delay is mostly buffers or one large fanout is
therefore not an RTL fault by itself. Hold figures before clock tree synthesis are only
indicative, and most negative values are the macros' own hold requirements at an ideal
clock.

Each endpoint is assigned to the unit of its register (or to the top for an output port),
so a path that crosses units counts for the unit that captures it. The summary
(``build/syn/reports/ihp-sg13g2/cpd_top/base/synth_summary.txt``) holds the following
items:

* the worst setup slack as synthesized, per corner
* per unit, the cell count, the number of buffers among those cells, the area and the
  macro count as synthesized, and the worst setup slack, the number of failing setup
  endpoints and the worst hold slack at each corner
* the macro types used
* the worst setup path of each unit at each corner, and the 10 worst setup paths at each
  corner, each with its start and end point

The full path reports, with the worst path of each unit, are in
``synth_paths_slow.rpt`` and ``synth_paths_fast.rpt`` in the same directory. A negative
slack does not fail the run. It is fixed in the RTL.

Results
-------

``make synth`` was last run on revision 92cb281, with the DC gears and the zone near 0 Hz, the
erased cells of the measurement and every timing edit of the standalone table above its last
six rows. It was not run on the RTL of this revision, which adds those six rows' edits of the
estimator's noise product, back end and hold-term queue, the equalizer's reciprocal products,
the front end's IQ stage and the loops' arctangent. The run took 5,094 s. The following table gives its summary, with the slack
after fanout repair. The top level itself has 2 cells and 9.28 ns.

====== ========= ========= ========== ====== ============ ========= ============
Unit   Cells     Buffers   Area, mm2  Macros Slow setup,  Failing   Fast setup,
                                             ns           endpoints ns
====== ========= ========= ========== ====== ============ ========= ============
regs   12,210    2,092     0.33       1      5.35         0         8.12
fe     207,997   107,311   2.03       0      -0.06        17        7.88
ts     77,075    40,787    1.36       1      4.24         0         9.95
fft    119,102   61,298    3.66       24     1.89         0         8.60
pilot  16,529    2,336     0.26       0      6.86         0         8.44
acq    44,188    12,424    0.55       0      5.46         0         10.23
loop   764,569   392,973   7.76       0      -0.12        4         7.80
est    1,134,499 584,917   14.51      9      -1.55        311       7.30
eq     83,466    43,403    1.04       0      -0.11        2         7.86
meas   97,302    50,938    3.70       10     2.23         0         8.53
fmt    3,293     366       1.04       2      2.16         0         8.49
lock   1,433     101       0.02       0      9.64         0         11.97
total  2,561,665 1,298,946 36.26      47
====== ========= ========= ========== ====== ============ ========= ============

The worst setup slack as synthesized, before fanout repair, is -27.9 ns at the slow corner and
-2.8 ns at the fast one. Every unit meets setup at the fast corner. The estimator's worst path
now runs from the noise table's read data into the fall product (``u_noise.product_high``,
-1.55 ns), and the next from the FFT's descriptor register into the zone bounds of the
estimator's hold-term store (``u_terms.queued``, -1.22 ns), which are formed in the clock that
writes the terms. The loops miss by 0.12 ns in an arctangent's sign copies, the front end by
0.06 ns from a select copy of the IQ stage into its power product, and the equalizer by
0.11 ns from ``s3_check`` into the reciprocal, whose RTL differs from the run before only by
the erased bit. Timing and area are not closed. Every unit below the 1.37 ns margin misses
it, and the estimator (14.51 mm2) and the front end (2.03 mm2) miss their area aims of about 2
and 0.8 mm2.

The run before it, of revision 9d81516, without those edits, gave loop -4.63 ns (the CPE's
``keep_first`` flag into its sum registers), est -4.38 (the symbol descriptor into the noise
unit's fall product), fe -0.11, eq 0.40 and fft 2.31 ns with 2,512,306 cells and 35.61 mm2.
The run before that one, on a development revision with the estimator and loop edits of
9d81516 plus an earlier form of the DC gears, gave est -3.37 ns (the same descriptor path),
loop -3.06 (stage 3 of a rotator of the CPE ramp), fe -0.38, fft 2.01, pilot 6.89 and eq
0.40 ns with 2,520,353 cells and 35.73 mm2. The same loop RTL moved from -3.06 to -4.63 ns
between those two runs, with a different worst path.
The run before those, on the revision with the manual CPE screen and the shortened replacement
rows, gave est -31.75 ns (a valid bit of the grid writer that enabled 3,946 flops of the
outlier rule's fill coefficients, unbuffered by the repair), loop -5.82 (the CPE store's
``read_valid``, 1,545 loads), fft -3.72 and pilot -3.03 (the estimator's segment start
through its input ready into the FFT's CIR read and the pilot walk), fe -0.15 and eq 0.40 ns,
with 2,464,515 cells and 35.09 mm2.
The run before that one, on the revision with the held pilot left out of its segment's
anchors, gave est -7.53, fft -5.29, pilot -4.58, loop -1.97, fe 0.11 and eq 0.40 ns with
2,325,389 cells and 33.75 mm2.
The run before it, on the revision with the DC gain tables, the noise rules in sixteenths of
an octave and the CPE consistency test, gave est -8.09 ns (the held pilot's count into the
tap values of the segment-end screen), fe -3.45 (the framer's boundary sequence number into
the DC ratio's armed index), loop -0.98, eq 0.40 and fft 3.40 ns, with 2,232,094 cells and
32.66 mm2.
The run before that one, on the revision before the DC gain tables, the noise rules, the CPE
consistency test and the later pipelining, gave est -12.15 ns (the back end's coefficient
table into ``s1_coef``), loop -1.62, fe -0.99 (the AGC's ``level_valid`` into its level
register), fft -0.17 and eq -0.19 ns, with 2,142,823 cells and 31.67 mm2. An earlier run
gave est -9.84, loop -2.60, fe -2.03, fft -1.10 and eq -0.32 ns with 30.10 mm2.

Standalone timing
-----------------

A module can be timed on its own with ``scripts/unit_timing.sh``, which is quicker than a
full run. The script runs the flow's synthesis with the module as the top
(interface ports become flat ports named after their members), with the platform, corners,
SRAM macros and table mapping of ``make synth`` and the port constraints of section 2. It
then applies the fanout repair of section 4 without placement, on one thread, and writes
its summary and path reports under ``build/timing/``. A module is timed with the following
command, where the optional second argument is another source tree, for example an
exported copy of the previous revision.

.. code-block:: text

   scripts/unit_timing.sh cpd_est_back [SOURCE_ROOT]

These figures are standalone. They contain no wire load, no placement and none of the
neighbouring logic, and a module synthesized alone is mapped with fewer buffers than inside
its unit. A port is given 30% of the period outside the module, which is pessimistic where
the neighbour drives it straight from a register, so the worst path that starts at a
register is given as well. A whole unit is timed the same way where the module alone does
not show its paths (``cpd_loop`` for the arctangent, whose six instances are flattened into
it).

The following table gives the worst setup slack in ns at the slow corner after the fanout
repair. "Before" is the revision preceding the timing edits that the table names and "after" is
the revision with them. The run of section 5 contains the after revision of every row except
the last six, which are the timing edits of this revision and were not run in the full-size
synthesis. The register columns give the worst path that starts at a register.

===================== ============= ============= ============= ============= ==========================
Module                Before, all   Before, regs  After, all    After, regs   Worst path after
===================== ============= ============= ============= ============= ==========================
``cpd_est_back``      -40.71        -15.95        -14.10        -10.16        ``last_phase`` to ``s1_coef``
``cpd_fe_agc``        -1.07         2.36          -0.01         3.69          ``in_i`` port to ``error``
``cpd_loop_atan``     3.51          3.51          3.77          3.77          step copy to ``work_y``
``cpd_est_hold``      0.34          0.34          1.14          1.14          rotator table
``cpd_fe``            -4.34         -1.49         -2.25         0.04          AGC settings port to AGC
``cpd_est_outlier``   -2.83         -1.24         0.78          0.78          coefficient to ``re_q``
``cpd_fe_dc_ratio``   0.82          0.82          1.30          1.30          serial product
``cpd_fe_dc``         new           new           2.01          2.01          report step
``cpd_loop``          -3.54         -3.04         -2.40         -1.38         ``bw6`` port to ``jump_high``
``cpd_eq``            -0.25         -0.25         0.66          0.66          ``s4_recip`` to ``s5_product_i``
``cpd_fft_cir``       4.90          7.83          4.75          7.83          ``grid_q`` port to ``xform_peak``
``cpd_fe``            -2.25         0.04          -1.60         -0.73         ``bw6`` port to ``post_advance``
``cpd_loop``          -2.40         -1.38         -1.05         -1.05         rotator ``s1_turn`` to ``s2_sine``
``cpd_eq``            0.66          0.66          1.26          1.26          ``s3_check`` to ``s4_recip``
``cpd_est_outlier``   -15.33        -0.53         -2.89         -2.89         ``predicted`` to ``error``
``cpd_est_grid``      -7.39         -7.39         -2.65         -2.65         outlier ``predicted`` to ``error``
``cpd_est_back``      -7.12         -3.30         -3.05         -3.05         FIFO head to ``out.first`` port
``cpd_fe``            -7.00         -3.22         -3.80         -1.57         AGC settings port to AGC
``cpd_fe_dc``         1.95          5.68          2.25          6.12          report port to report step
``cpd_fe_dc``         2.25          6.12          1.57          5.30          hold decision into the accumulator
``cpd_fe_dc_hold``    3.84          8.21          3.76          8.00          not recorded
``cpd_est_noise``     1.66          5.81          2.73          5.81          ``residual`` port to ``cp_delta``
``cpd_est_cordic``    4.31          7.13          4.09          7.20          ``y`` port to ``work_y``
``cpd_est_rotator``   4.54          4.54          5.67          5.67          ``s2_sine`` to ``s3_i_sine``
``cpd_est_outlier``   -2.89         -2.89         0.43          0.43          ``filled`` to ``re_i``
``cpd_est_back``      -3.05         -3.05         -3.77         -1.01         ``reference`` port to residual
``cpd_loop_rotator``  3.03          3.03          4.92          4.92          ``s3_q`` to ``s4_trim_q``
``cpd_loop_atan``     6.09          6.85          6.32          6.58          ``y`` port to ``fold_y``
``cpd_loop``          -3.08         -3.08         -0.21         -0.21         arctangent sign copy to ``angle``
``cpd_fe_agc``        0.52          4.24          1.46          4.27          ``in_q`` port to ``level_q``
``cpd_fe_farrow``     3.00          3.00          3.63          3.63          ``mu_q`` to ``cube_low``
``cpd_fe``            -7.00         -3.22         -7.01         -3.64         DC ratio ``armed_index``
``cpd_est_noise``     2.73          5.81          2.41          5.43          ``fall`` to the fall product
``cpd_est_back``      -3.77         -1.01         -3.34         -0.63         ``r2_scale`` to ``r3_scaled``
``cpd_est``           not run       not run       -1.92         -1.92         grid screen ``tap_first``
``cpd_eq``            1.27          1.27          1.38          1.38          ``s4_cross_q`` to ``s5_lower``
``cpd_fe``            -2.33         -1.74         -1.25         0.47          ``loop.step_corr`` port
``cpd_loop_atan``     6.32          6.58          5.89          6.76          ``work_x`` to ``angle``
===================== ============= ============= ============= ============= ==========================

In ``cpd_est_back`` the failing endpoints fall from 1,313 to 338. The window registers have
4.47 ns and the per-tap shift registers 1.68 ns, while stage 2 has -0.05 ns and the fetch
pointer -0.20 ns. The worst path now runs
from the head cell position through the filter row into the coefficient table, which is
mapped to logic in front of ``s1_coef``, so the estimator still misses. Inside ``cpd_loop``
the worst paths into the six arctangents had -1.78 to
-5.38 ns before the change and have -0.12 to -1.31 ns after it, against 3.51 and 3.77 ns for
the arctangent alone. What remains runs through both micro-rotations of a clock (adder,
shift, adder), so the arctangent still misses inside its unit.

In ``cpd_est_back`` the shift decision of the filter window is registered in one copy per
tap and applied to the stored taps a clock later, so the window registers are steered from
flops. Stage 1 loads on every clock, and the shift, bypass and mirror selects are applied in
stage 2 in front of the products. The fetch pointer is a register. Every port is unchanged
at every clock after reset.

In ``cpd_fe_agc`` the step product has its own 16 x 17 multiplier and the shared
multipliers select on ``level_valid``, which removes the normalization shift and clamp from
the paths into the level and error registers. The remaining port path assumes 4.1 ns
outside the module, while ``in_i`` comes straight from the Farrow output register.

The barrel shifters of the arctangent are replaced by one-hot copies of the step number,
one per shifter, and its control registers carry ``keep``. In the symbol timeline
(``cpd_est_hold``) the space flag of the output FIFO is registered from the next count in
two copies per pipeline stage, in place of one compare that enabled roughly 1,500
registers. The standalone mapping had already buffered that net, so the rotator sets the
slack in both revisions. Every replicated register is declared inside its own generate
block and its process carries ``keep``, because synthesis merges copies that are bits of
one array.

In ``cpd_fe`` the mixer multipliers take the sample from one register of the IQ stage,
which holds the in-phase part and then the quadrature part, and each multiplier keeps its
own trig operand. The NCO slope multiplier takes its table entry from a register in the
same way. In the revision before, the sample and trig selects were placed in front of the
16 x 18 products, and the worst register path ran from the strobe register into
``u_mixer.q_sin`` (-1.07 ns). The mixer and NCO paths lie outside the 10 worst register
paths (-0.02 ns or better), the failing endpoints at the slow corner fall from 822 to 167,
and no path from ``rst_n`` is among the 10 worst at either corner. The worst path of the module starts at a configuration
port (the AGC settings) and assumes 4.1 ns outside the module, while the register file
drives it from a register. The worst register path runs through the AGC loop from ``acc`` to
``error``. The fast corner has 3.72 ns after the repair.

The later ``cpd_fe`` row is for the AGC edit of this revision. The power error is formed in
the step clock from the registered power, the lower clamp is a compare of the power against
a limit registered from the target, and the accumulator limits are bit tests, so the update
still applies from output n + 1. The AGC's own register paths go from -0.62 to 0.52 ns. The
worst register path lies in the Farrow resampler in both runs, whose RTL is unchanged, so its
move from -1.49 to 0.04 ns is a difference of mapping. In section 5 the front end misses by
2.03 ns on a Farrow coefficient register into the branch product.

In ``cpd_est_outlier`` the coefficient tables of the filter class are read into registers,
because the class changes only per symbol, which removes the path from the class through the
tables into the tap products (-5.26 and -1.96 ns before this edit). The before figures of the
table are for that revision, whose tap-product stage formed each complex product with its
adder in one clock and took ``in_value`` straight into the fill products. In the after
revision each tap registers its four real products, stage 2 sums them, and the newest fill
tap takes its entry from the history register a clock later and joins the sum in stage 3,
so every entry leaves the rule at the same clock as before. No endpoint fails at either
corner, the cells fall from 336,899 to 320,956, and the worst path is a single 18 × 18
product. ``cpd_fe_dc_ratio`` and ``cpd_fe_dc`` hold the DC reports of the front end and meet
timing alone. ``cpd_fe_dc_ratio`` forms its products with one serial multiplier shared with
the divider, in at most 640 clocks a report, with 17,820 cells in place of 30,685.

The last three rows are for the selects of the outlier rule, the grid bank and the back end.
A valid bit of the grid writer enabled 3,946 coefficient flops of the outlier rule, and the
back end's stage valid 1,587 flops, nets that the repair leaves unbuffered. The outlier rule
now takes its history shift and fill-row select from one register copy per tap, its first two
stages and back-end stages 2 to 5 load at every clock, the grid keeps eight copies of the
fetch pointer, and the screen, each side's angle and each predicted span-end point take one
clock more. The outlier rule's path from the predicted value into its error was left to the
later edit of its stages described below.

The estimator's input now passes a two-entry register stage, and its front end takes cells
against eight credits instead of stalling, so the ready given to the FFT and the pilot
generator depends only on the estimator's registers and the valids of those two units.
``cpd_fft`` alone goes from 0.87 to 1.08 ns and
``cpd_est_front`` from 3.19 to 2.71 ns, whose ``enable`` output now leaves a flop. The CPE
store of the loops loads its lane registers at every clock, its keep and consistency
decisions take a clock each, and the CPE latency becomes 59 clocks. ``cpd_loop`` alone goes
from -6.37 ns with 1,419 failing endpoints to -3.08 ns with 328, with its worst path in
stage 3 of the loop's own rotator.
The last ``cpd_fe`` row compares the revision before the DC gears with the revision that adds
them. Before it, the worst register path ran from the waiting entry of the DC ratio unit
(``u_dc_ratio.queue``) into ``u_dc_ratio.armed_index``, and the worst path of the module from
``loop.bnd_seq`` to the same register, because a framed boundary compared its sequence number
with the head entry and the last step taken and armed the entry in the same clock. The ratio
unit now registers those comparisons a clock after the boundary and arms the entry a clock
later, and it registers each report on arrival before its run-range test. In the after run the
worst DC path from a register has 0.95 ns (the loop gear into the accumulator) and the worst
from a port -0.57 ns (a configuration port into the corrected sample). The worst paths of the
module lie in the AGC (``u_agc.level_valid`` into the level registers), whose RTL is unchanged,
and the failing endpoints at the slow corner fall from 558 to 168. That AGC path moves with the
mapping: it read 0.38 ns from a register in a run of an intermediate revision with the same AGC
and ratio unit. The gear count and the latched correction take
``cpd_fe_dc`` from 19,976 to 21,007 cells.

The worst path of the estimator in the run before that of section 5 (-9.84 ns) starts at the read pointer of the
timeline's output FIFO, which selects the head entry for 340 loads, and runs through the
start decision of ``cpd_est_core`` (164 loads) and the symbol clear of the grid writer (192
loads) into its state. The FIFO now keeps its head entry in a register that follows the read
pointer, so its output leaves a flop at every clock with the same value. The start decision
is registered in one copy for each unit of the core (front end, grid writer, back end, noise,
export and the core's own settings), and the first cell waits one clock in a start state,
so every unit clears its symbol state from a register of its own. A symbol therefore starts
one clock later than before, and every output value is unchanged. ``cpd_est_core`` has not
been timed alone with these edits.

``cpd_loop_cpe`` was timed alone with the consistency test of the CPE (before the split
below). Its worst register path, -1.02 ns at the slow corner, ran through the 21 × 21
products of a pilot's change and that of its neighbour, and its worst path overall, -2.39 ns,
from the ``cp_q`` port into the pilot power (4.55 ns at the fast corner, 164 failing
endpoints at the slow one). The neighbour's change is now split at bit 11, so each product
is 21 × 10 or 21 × 12 and the halves are joined in the decision clock, with the same
results. That revision has not been timed.

In ``cpd_loop`` the clock loop registers the frame load from stage 1 and the CPE copies it
once per lane group. Each lane read takes its select and enable from two copies of the scan
counter of its own, one for the pass values and one for the frame values, and the turn stage
of the CPE ramp registers the product of the slope and B before it is compared with the
frame position plus and minus the bound. The before figures of the table are those of the
revision with these copies.

The after figures contain the following edits. The jump product of the clock loop is formed
from two products split at the middle of the position gain, which are summed a clock later
and rounded in the stage before the post. The odd multiples of B for the walk compares are
registered with the walk position. Each CPE lane keeps its own copy of the rejection factor,
and the lane registers hold the products of the two halves of the factor and the four drift
products, which the keep clock sums in front of the bound compare and the drift registers.
The pilot total takes both squares in one three-operand sum, and the derotation takes the
frame ramp on the negated bin. Every register is loaded with the same value at the same
clock as before. The failing endpoints at the slow corner fall from 396 to 165, and the
fast corner has 4.09 ns before and 4.54 ns after (6.69 and 7.34 ns from the registers).

The worst paths of ``cpd_loop`` start at the ``bw6`` configuration port, which assumes
4.1 ns outside the module while the register file drives it from a register, and run through
the gain selects into the jump and carrier start products. The worst register path runs from
the angle of the frame arctangent through the slope difference into the turn product of the
CPE ramp (-1.38 ns). The rotators of the ramp (-1.17 ns) and the arctangents (-1.15 ns)
follow. Two later edits are not contained in the after figures. The clock loop takes the
position gain from a register, because the channel mode is static, which removes the gain
select from the jump products. The ramp keeps its gain negated, so that the pilot phase
needs no negation after its rounding.

In ``cpd_eq`` stage 1 registers the four cross products of a cell and stage 2, which only
carries the cross terms, sums them. The failing endpoints at the slow corner fall from 2 to
0. The CIR skip counter of ``cpd_fft_cir`` forms the saturated count plus one and plus two
from its register, and the grid handshake only selects between them. The path of section 5
into that counter starts in the estimator, so the standalone run of ``cpd_fft_cir`` is led
by other port paths in both revisions.

The last three rows are for the timing edits of the resampler, the loops and the equalizer.
Their before figures are the after figures of the earlier rows, and every port of the three
modules keeps its value at every clock.

In the Farrow resampler of ``cpd_fe`` every tap product is formed as two half products, split
at the middle of the coefficient, and each of the sixteen multipliers takes its own copy of its
coefficient half. The branch stage sums the halves with the taps. The term products are split
at the middle of the weight in the same way. The square of μ' has a multiplier of its own, and
the cube is formed as two half products in the clock after the square and summed a clock
later, so the weight of branch 3 is loaded a clock after the other weights, two clocks before
its first use. The worst resampler path had 0.04 ns and -1.49 ns in two runs of the RTL before
(a coefficient register with 244 loads into the branch product) and has 1.94 ns after, from μ'
into the square. The mixer has 1.51 ns and the NCO 2.24 ns. The after run also contains the
DC report modules (214,534 cells against 138,642). Its failing paths start at configuration
ports (``bw6`` into ``u_timing.post_advance`` and the AGC settings into the AGC level), which
assume 4.1 ns outside the module, or lie in the DC ratio (-0.73 ns from ``reference_q`` into
``power``).

In ``cpd_loop`` the arctangent adds the half LSB of its output to z when z is loaded, so its
angle is a select of z, and every micro-rotation forms both directions, of which the sign of y
picks one through an AND-OR. The CPE ramp takes the two frame angles in place of their
difference and multiplies each by B at the start. At the same edge the wrap of their 16-bit
difference selects bounds that are moved by one turn times B, which run freely through a
fourth register, and each turn compare is then the sign of one three-operand sum. Each ramp
lane keeps its own copy of the gain and of the scan counter, and the phasor and drift groups
of the CPE are sums of masked terms. In the clock loop every odd multiple of B for the walk is
one sum or difference of shifted copies of B and 3B, which are registered in stage 0, and the
position gain registers carry ``keep``, because every gain bit is ``bw6`` or its inverse and
synthesis had merged them into two flops. The carrier start gain and the fast clock gain are
registers, loaded from ``bw6`` and the value that ``last_gi128`` takes at the same edge. The
after run also contains the two later edits of the earlier row. The failing endpoints at the
slow corner fall from 165 to 78, and the fast corner has 6.41 ns (7.47 ns from the registers).
The rotators of the derotation and of the ramp lead (-1.05 and -1.04 ns, from ``s1_turn``
into the trig registers of ``cpd_est_rotator``). The angle products of the turn have -0.45 ns
through the zero flag of the arctangent, the phasor sums -0.34 ns, the ramp phases -0.28 ns
and the arctangents -0.04 ns. A run between the two sets of edits had the walk multiples at
-1.94 ns and the drift sums at -1.78 ns, and both now have more than 1.5 ns.

In ``cpd_eq`` each equalized product takes its own copy of the reciprocal, and each square
takes its two operands from two copies of the estimate. With one copy for both squares their
paths had 0.62 ns, and now they have more than 1.5 ns. The products have 1.35 ns, and the Newton
step into the reciprocal leads with 1.26 ns.

The rows from the second ``cpd_fe_dc`` row on are for the edits of the revision that adds
the zone near 0 Hz and the timing edits that go with it. The front end's DC stage gains the
age of the correction, the zone table and its two registered products and the loop terms at
both gains, which take ``cpd_fe_dc`` from 21,007 to 27,569 cells. Its worst register path
runs from the hold decision into the accumulator, and no DC path is among the 10 worst of
``cpd_fe``.

In section 5 the estimator's worst path ran from the symbol descriptor in ``cpd_est_core``
into the fall-scaling products of the noise unit. The noise unit now compares the exponent of
a table entry for equality with five targets, the symbol's exponent minus two to plus two,
registered from the descriptor a clock after the setup of the symbol, so no descriptor field
reaches the products. The slope CORDIC takes its shifts and its angle step from one-hot copies
of the step number. The rotator turns its input by the quadrant in stage 2, forms each
corrected table value as one product sum, registers its four real products in stage 3 and
rounds with one adder. The outlier rule registers the prediction error in stage 4, the squares
in stage 5 and the error energy and predicted power in stage 6, and compares the energy with
64 times each of the two earlier errors apart, which gives the decision of the compare with
their maximum. No endpoint of the rule fails now. It decides two clocks later, so the grid
writer issues each of the three entries after an entry replaced without the tests seven
clocks after the one before it, where it took five. Grid pilots reach the writer at least
P = 12 clocks apart, so this costs at most 6 clocks per such entry. In the estimator's unit
tests most symbols take 2 clocks more and the largest increase is 48 clocks, against a symbol
period of at least 33,024 clocks. The output FIFO of ``cpd_est_back`` keeps its head in a
register and stores the first and last flags with each entry, and each filter tap takes its
own copies of its selects. Its worst paths start at the ``reference`` and ``step`` ports,
which assume 4.1 ns outside the module while the core drives them from registers, and its
worst register path (-1.01 ns) runs from ``s4_level`` into the spread product of stage 5.
Every register of the noise unit, the CORDIC and the rotator takes the same value at the same
clock as before, and every output beat of the estimator is unchanged.

The loops' rotator splits each table value at bit 9 and spreads the products and the
first-order corrections over stages 2 to 4, so it takes five clocks and the CPE latency is 61
clocks against ``CPE_WAIT`` 64. Each arctangent clock and each pilot phase stage sums its
second micro-rotation in carry-save form from shifted registers, once for each carry into the
shift position. The sign of y is kept in three register copies. The phasor sums of the CPE
take their load and first flags from six copies, which replaces the ``keep_first`` net of the
-4.63 ns path of section 5, and the cross-product magnitude and the pilot total no longer wait
for a negation or a clear in front of their sums. Alone, the arctangent and the rotator met
the period before these edits, while inside ``cpd_loop`` the same paths had -1.56 and -3.08
ns. After them 11 endpoints of ``cpd_loop`` fail: an arctangent's arithmetic behind a sign
copy with 45 loads, the first pilot phase stage (-0.18 ns) and a lane product of the
consistency test (-0.03 ns). The fast corner has 6.32 ns. The rotator row was taken before its
correction products were registered apart.

In the front end each operand of the shared multipliers of the AGC and the IQ stage selects on
its own register copy of the stage valid, and the gain and the IQ corrections are taken from
their accumulators alone, without the override select, so an override or a preset acts a
clock later. The nominal step of the resampler is a register loaded from ``bw6``, and the
Farrow operands, coefficient copies and products load in every clock. The last ``cpd_fe`` row
was timed on a revision without the DC gears, whose worst paths lie in the DC ratio unit.
Inside ``cpd_fe`` the worst AGC path goes from -3.05 ns (the AGC settings port into
``level_q``) to 0.36 ns, a path of about 110 gates through the 22 x 17 gain product, its
rounding and its limit. The Farrow resampler alone goes from 0.84 to 0.80 mm2.

Layout
------

``make pnr`` lays out the units of ``cpd_top`` one by one in the stock OpenROAD flow. The
block has about 2.6 million cells as synthesized, far past the 40,000 at which the
requirements allow a layout unit by unit, and no unit has a size parameter to reduce. Every
unit uses the same configuration (``syn/pnr.mk`` with ``UNIT`` set to the instance name
without ``u_``) and the same constraints (``syn/constraint.sdc``), so each unit's ports get
the delays of section 2, as though every neighbour were a register beside the port. The
glue of ``cpd_top`` (2 cells) and the wires between units are not laid out.

Each unit is laid out from a clean directory ``build/pnr/UNIT/``. The flow synthesizes the
unit alone with the settings of ``make synth`` (interface ports become flat ports, and
``cpd_acq`` gets the ``CPE_WAIT`` of its instance), and then runs floorplan, placement,
clock tree synthesis, global and detailed routing, fill and extraction with the platform's
OpenRCX rules. ``PNR_JOBS`` units run at a time (3 by default), and every unit is laid out
even when another fails. The floorplan settings are given in the following table.

=========================== ============== ==================================================
Setting                     Value          Reason
=========================== ============== ==================================================
``CORE_UTILIZATION``        45%            Of the synthesized area, which still holds the
                                           mapper's buffers
``CORE_MARGIN``             20 um          Room for the core ring on TopMetal1 and TopMetal2
``PLACE_DENSITY``           0.60
``MACRO_PLACE_HALO``        20 um x 20 um
``HOLD_SLACK_MARGIN``       0.2 ns         Of ``config.mk``
=========================== ============== ==================================================

The rows are cut at the macros, and the global router takes the platform's capacity
adjustment of 5% on Metal2 to Metal5.

The core grid has a ring and stripes on TopMetal1 and TopMetal2 and Metal1 rails, as on the
platform. The SRAM supplies ``VDD!``, ``VDDARRAY!`` and ``VSS!`` are Metal4 straps, and
``VDD!`` covers only the bottom 39 um of a macro. Metal5 stripes at a 20 um pitch cross
every strap over each macro and meet the TopMetal1 stripes.

After the flow ends, ``pnr_check.tcl`` reads the final layout and its extracted parasitics
with a propagated clock and writes ``build/pnr/UNIT/reports/ihp-sg13g2/MODULE/base/pnr_check.txt``.
A unit passes when every check of the following table holds, and ``make pnr`` fails when any
unit fails or has no report.

============================ ==========================================================
Check                        Pass
============================ ==========================================================
Routing                      Every net routed
Router DRC                   No marker in the detailed router's last report
Supplies                     Every shape and pin of ``VDD`` and of ``VSS`` connected
Setup, slow and fast corner  Worst slack 0 ns or more, with the port delays of section 2
Hold, slow and fast corner   Worst slack 0 ns or more, with minimum port delays of 0 ns
============================ ==========================================================

Layout results
--------------

Five units were laid out to the end with this configuration and the RTL of this revision,
each alone on a machine shared with the other layouts (wall time 514 s for ``lock`` and 4.7
to 5.0 hours for the others). The following table gives what ``pnr_check.tcl`` reported,
with slack in ns.

====== ====== ================ ====== ====== ====== ====== ==============================
Unit   Cells  Die, um          Slow   Slow   Fast   Fast   Result
                               setup  hold   setup  hold
====== ====== ================ ====== ====== ====== ====== ==============================
lock   2,020  250.4 x 250.4    5.579  0.462  7.930  0.192  pass
regs   15,161 886.9 x 886.9    1.167  0.269  4.410  0.127  pass
pilot  18,461 791.3 x 791.3    1.363  0.470  6.328  0.194  pass
acq    38,214 1147.0 x 1147.0  0.580  0.321  3.524  0.149  pass
ts     45,688 1559.5 x 1559.5  0.118  -0.011 5.793  0.017  fail, 2 hold endpoints
====== ====== ================ ====== ====== ====== ====== ==============================

Every net of these five units is routed, the detailed router left no DRC marker, and both
supplies are connected. In ``ts`` the two failing endpoints are data inputs of the
correlator's 4096 x 16 macro, driven straight from a flop. The macro's hold time is 0.486
ns at the slow corner, and the repair left 0.2 ns of hold margin with the global router's
parasitics, which the extracted parasitics took away.

The other seven units have no finished layout. The runs of ``fmt``, ``meas`` and ``fft``
were stopped or failed at global routing, the runs of ``eq`` and ``fe`` were stopped in
detailed routing and in clock tree synthesis, ``est`` was stopped in synthesis, and ``loop``
was not started. The following table gives how far each got. The RTL of ``eq``, ``fe``,
``est`` and ``loop`` has changed since (timing edits), and none of the seven was run again
after that change.

====== ============ ===================================================================
Unit   Cells        Furthest step
====== ============ ===================================================================
fmt    3,293        Global routing still had overflow after 29 of its 30 extra
                    iterations when it was stopped. Every signal of the two 2048 x 64
                    macros leaves by the channel between their pin edges, and the router
                    found no horizontal capacity at the channel's mouth, in the column of
                    a TopMetal1 stripe whose via stacks reach the rails there. A trial with
                    a 40 x 60 um halo and rows cut at the halo routed without overflow,
                    but detailed placement then failed on 43 buffers of the timing repair
                    in the channel, so it was not kept.
meas   97,302       Stopped in global placement
fft    119,102      Stopped in global placement
eq     83,466       Setup 0.066 ns and hold 0.202 ns after global routing; stopped in
                    detailed routing with 30,500 markers in its last reported pass
fe     207,997      Setup 0.29 ns after detailed placement; stopped in clock tree synthesis
                    (the floorplan's timing repair alone took 2,363 s)
est    1,134,499    Stopped in synthesis after 80 minutes
loop   764,569      Not started
====== ============ ===================================================================

The cell counts of the second table are those of the full-size synthesis. At about 30,000
cells an hour of routing, ``est`` and ``loop`` would need days each, so ``make pnr`` cannot
pass before their area comes down toward the aims of the architecture.

Gate-level simulation
---------------------

``make gate`` compares two netlists of ``cpd_top`` with the RTL on the manual GI 1/64 clean
case of ``top_clean_gi64``. The mapped netlist is the one that ``make synth`` writes
(``build/syn/results/ihp-sg13g2/cpd_top/base/1_2_yosys.v``, or the file named by
``GATE_NETLIST``), and the target fails when it is missing. The word-level netlist is built
by the slang frontend and the coarse part of ``synth`` from ``rtl/cpd.f`` without
``CPD_IHP_SRAM`` (``dv/gate/tb_gate_top.ys``). Its arithmetic stays in operator form and
every RAM stays an array behind the behavioural ``cpd_ram_sp`` model, so it compiles in
Verilator in a few minutes.

The four runs are given in the following table. Both Verilator runs start from random
state and must pass the cell checks of ``top_clean_gi64``.

========== =========== ====================== ==============================================
Run        Netlist     Simulator              Checks
========== =========== ====================== ==============================================
RTL        none        Verilator, two-state   Cell checks, and a trace of every port at
                                              every clock
Word-level word-level  Verilator, two-state   Cell checks, and every output beat against
                                              the RTL run
Replay     word-level  Icarus, from X         Outputs against the trace, which also drives
                                              the inputs, over the whole trace
Replay     mapped      Icarus, from X         Outputs against the trace, which also drives
                                              the inputs, for ``GATE_CLOCKS`` clocks
========== =========== ====================== ==============================================

The replay of the mapped netlist compiles it with ``-gno-specify``, the cell models of
``libs.ref/sg13g2_stdcell/verilog`` and the SRAM models of ``libs.ref/sg13g2_sram/verilog``,
all read where the PDK keeps them. Icarus still drives the delayed nets of ``$setuphold``
and ``$recrem`` from their ports, which the flops and macros clock through. Every flop and
macro output starts at X. ``pready``, ``pslverr``, ``irq`` and ``m_axis_tvalid`` must be
known and equal to the RTL at every clock from the reset release on, in both replays. ``m_axis_tdata``,
``m_axis_tuser`` and ``m_axis_tlast`` are compared at every clock with ``m_axis_tvalid``
high, and ``prdata`` at every APB read. Any difference fails the run. ``GATE_CLOCKS`` is
2,000 by default and 0 replays the whole trace. A replay that stops before the end of the
trace passes without an output beat.

The trace holds 219,573 clocks. The reset is released at clock 21, the register accesses
start there and the samples at clock 62, and the first output beat leaves at clock 41,437.
The default replay therefore covers the reset, the first 5 register reads and the start of
the front end, but no output beat.

The mapped netlist is not run through the whole test, for the following reasons:

* Verilator 5.052 builds the netlist with the cell models but does not simulate them
  correctly. It ignores ``$recrem``, which alone drives ``delayed_RESET_B`` of the flops with
  reset, so every such flop stays in reset. With that net driven by a bound assignment, the
  sequential primitive ``ihp_dff_r`` still takes the new value of a flop that feeds it in the
  same clock, and a mapped ``cpd_meas_lock`` differed from Icarus and from its RTL in 63 of
  20,000 clocks.
* Icarus simulates the mapped units correctly but slowly. The following table gives its
  cost on mapped units of the unit layouts, with random inputs at every clock, beside a
  scaling to the 2,561,665 cells of section 5.

============================ ============ ============ ============ ===================
Netlist                      Cells        Compile      Simulation   Time per clock
                                          memory       memory
============================ ============ ============ ============ ===================
``cpd_eq``                   85,403       0.66 GB      0.23 GB      43 ms
``cpd_fe``                   209,269      1.62 GB      0.57 GB      about 100 ms
``cpd_top``, scaled          2,561,665    about 20 GB  about 7 GB   about 1.3 s
============================ ============ ============ ============ ===================

At that rate the whole trace would take about 80 hours, and the compile alone needs most of
the memory of a 24 GiB machine. The mapped ``cpd_meas_lock``, ``cpd_fmt``, ``cpd_regs``,
``cpd_pilot`` and ``cpd_eq`` gave the same known outputs in Icarus as their word-level
netlists on 2,000 to 20,000 clocks of random inputs. Outputs that one side left at X were
not compared.

The slang frontend types a bit-select or part-select of a value whose type is a signed
typedef (``phase_t``, for example) as signed, where IEEE 1800-2017 11.8.1 makes it
unsigned. Verilator follows the standard, so such a select that is widened gives other bits
in the netlist. In the RTL such a select is assigned to an unsigned net of its own width
before it is widened. The unit test ``gate_est_rotator`` compares a netlist of
``cpd_est_rotator`` with its RTL at every clock on random stimulus.

The following table gives the figures of the runs of ``make gate`` on this revision. The
mapped netlist of this revision's ``make synth`` was not ready in time, so its replay has
not been run.

==================================================== ==================
Figure                                               Value
==================================================== ==================
Output beats of the word-level netlist that differ   0 of 16,545
Cell checks of ``top_clean_gi64`` on that netlist    pass, 55.43 dB
Word-level replay from X, clocks after the release   219,552
Differences in the word-level replay                 0
Mapped replay from X                                 not run
==================================================== ==================
