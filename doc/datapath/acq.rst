Probe pass and release datapath
-------------------------------

When the FFT engine finishes a transform it holds the result for a probe pass before the
drain. The acquisition unit fetches the window's continual-pilot list from the pilot
generator, reads each pilot bin and its two neighbours through the probe port, streams the
pilot values to the tracking loop, and decides by a vote whether the symbol is a preamble.
On a data symbol it then reads every candidate scattered-pilot carrier of the window to
check l mod Dy. It releases the symbol to the drain with its full descriptor.

The pass lengths from ``done`` to ``release_bus.valid`` for a window with 30 continual
pilots are given in the following table. They are small against the drain window of about
26,600 clocks.

================================ ============ =============
Symbol                           GI 1/64      GI 1/128
================================ ============ =============
Preamble                         137 clocks   137 clocks
Data symbol                      432 clocks   290 clocks
================================ ============ =============

Ports
~~~~~

The ports of ``cpd_acq`` are listed in the following table.

================ ========================== ===============================================
Port             Modport                    Use
================ ========================== ===============================================
``clk``          input                      Clock
``rst_n``        input                      Datapath reset, synchronous, active low
``cfg_bus``      ``cpd_cfg_if.acq``         Configuration in, ``acq_status`` and ``acq_events`` out
``release_bus``  ``cpd_release_if.acq``     Transform done in, symbol release out
``probe``        ``cpd_probe_if.acq``       Bin reads of the held result
``cplist``       ``cpd_cplist_if.acq``      Continual-pilot list of the window
``cp``           ``cpd_cp_if.acq``          Pilot values for the tracking loop
``loop``         ``cpd_loop_if.acq``        Common phase error of the symbol
``lock``         ``cpd_lock_if.acq``        Symbol ratio in, symbol report to the lock
                                            detectors
================ ========================== ===============================================

The release port is named ``release_bus`` because ``release`` is a SystemVerilog keyword.

Pass sequence
~~~~~~~~~~~~~

A pass runs in the following steps.

1. ``release_bus.done`` captures ``done_desc`` and ``done_exponent``, and ``cplist.start``
   pulses on the next clock.
2. List entries are taken with ``cplist.ready``. Each entry at span index s gives three probe
   requests on consecutive clocks, for bins b - 1, b and b + 1 (modulo 4096) with
   b = (s + 2296) mod 4096, which is FFT bin (s - 1800) mod 4096. The next entry is taken
   with the third request, so the port carries one request per clock while the list keeps up.
   An entry with ``empty`` set gives no request.
3. Each response is matched to its request 3 clocks later (``PROBE_LATENCY``). The pilot's
   own response leaves on ``cp`` one clock after it arrives.
4. The vote of a pilot is counted 7 clocks after its upper neighbour's response.
5. When the vote gives a data symbol, the comb pass starts in the clock of the last vote. It
   issues one probe per clock for 284 grid carriers at GI 1/64 or 142 at GI 1/128 and ends
   11 clocks after its last probe.
6. In automatic mode, while ``INT_VALID`` is 0, the integer offset search follows on every
   symbol, preamble or data, as given in section `Integer offset search`_.
7. The unit then waits ``CPE_WAIT`` clocks for the loop's CPE, forms the descriptor and
   raises ``release_bus.valid``. The wait starts after the last vote of a preamble, after
   the comb result of a data symbol or after the search decision, both of which come after the last pilot beat, so
   ``CPE_WAIT`` must be at least the loop's ``CPE_LATENCY``. The default is 32 and the top
   level sets 64. The valid stays high with a constant descriptor until ``release_bus.ready``.

The engine may signal ``done`` only while no pass is running, because it holds one result for
probing. A bound assertion checks this.

Pilot stream
~~~~~~~~~~~~

The ``cp`` stream carries one beat per list entry, in list order. ``span`` and ``sign`` are the
entry's, ``i`` and ``q`` are the probed bin as read, ``seq`` is the symbol's sequence number,
``first`` marks the first entry and ``last`` the entry that closed the list. A window with no
pilot gives no beat. The stream has no backpressure.

Preamble vote
~~~~~~~~~~~~~

The power of a probed bin is the exact 36-bit sum P = I^2 + Q^2. A pilot passes when its
power exceeds the threshold times the mean power of its two neighbours:

.. math::

   \mathrm{pass} \Leftrightarrow 512 \cdot P_b > T \cdot (P_{b-1} + P_{b+1})

where T is ``cfg.preamble_threshold`` read as unsigned Q8.8. The products are exact (45 and
53 bits). With n pilots in the list and m of them passing, the symbol is a preamble when
n > 0 and 2m < n. A list with no pilot gives a data symbol.

Each pilot has one vote whatever its power, so a single strong tone (ingress on continual pilot
96, for example) adds one vote and cannot turn a preamble into a data symbol. A threshold of
3.0 (0x0300) lies between the 49/9 power ratio of a continual pilot to unit-power data and the
ratio near 1 of an ordinary cell.

Scattered-pilot comb check
~~~~~~~~~~~~~~~~~~~~~~~~~~

The comb check measures which of the Dy = 4 scattered-pilot combs of (21.48) the symbol
carries. It runs on every symbol that the vote calls a data symbol and never on a preamble.

Grid walk. With Dx = 12 at GI 1/64 and 24 at GI 1/128 (from ``done_desc.gi128``), the grid
carriers are the window carriers k = ``window_start`` to ``window_start`` + 3407 with
k mod Dx = 0, taken in ascending order. A window holds exactly 3408 / Dx of them. Grid carrier
k belongs to comb j = (k mod 4·Dx) / Dx. Consecutive grid carriers are taken in groups of
four from the first one, so a group holds each comb once. At GI 1/128 the 142 grid carriers
leave a last group of two. The unit finds ``window_start`` mod 96 from the configuration without a divider, and from it
the first grid carrier and its comb, so the walk itself is a counter.

Probes. A grid carrier is probed only when Kmin <= k <= Kmax. Its bin is
(s + 2296) mod 4096 with s = k - ``window_start`` + 96, and its power is the exact 36-bit sum
P = I^2 + Q^2 of the probed mantissas. Notched carriers are probed like any other.

Votes. Each group casts one vote for the comb of its probed carrier with the largest P. On
equal power the earlier carrier wins. A group with no probed carrier casts no vote. With V_j
votes for comb j, V_max the largest count, j_max its comb and V_2 the largest count among the
other three combs, the comb is decided when

.. math::

   V_{max} \ge 8 \quad \mathrm{and} \quad V_{max} > 2 \cdot V_2

and undecided otherwise. When several combs share V_max the result is undecided, because
then V_2 = V_max.

A vote per group makes the test independent of the signal level and lets one carrier move
only one vote. A tone on one grid carrier, however strong, therefore cannot decide the comb,
whereas it can dominate a plain sum of power per comb. On a clean channel the boosted pilot
(power ratio 49/9 to unit-power data) wins nearly every group, so the true comb gets about
71 votes at GI 1/64 and 36 at GI 1/128. Random data without pilots gives about a quarter of
the votes to each comb. A continual pilot on a grid carrier has the power of a scattered
pilot and can take its group's vote away from the true comb.

Decision. Let l_c be the l that counting gives for the symbol (below) and
d = (j_max - l_c) mod 4. A decided comb with d != 0 is a mismatch. A mismatch is confirmed
when the previous released symbol was also a mismatch with the same d and the symbol's
``seq`` is the previous ``seq`` + 1. In automatic mode (``cfg.manual`` = 0) a confirmed
mismatch sets l = l_c + d (modulo 512) and flush = 1. In manual mode the check runs in the
same way, but a confirmed mismatch changes nothing and l stays equal to l_c. A mismatch that
is not confirmed is only remembered, because it may come from a damaged symbol. A preamble,
an undecided or agreeing comb and a confirmed mismatch each clear the remembered one. An
undecided data symbol is released as a data symbol with l = l_c.

In automatic mode l mod 4 is also measured again. A preamble, a symbol that is dropped at
release and a gap in ``seq`` each set a remeasure flag, which the reset also sets. A preamble
sets it because the count restarts at l_c = 0 after it, which is wrong when the vote was. In
automatic mode l_c counts missing symbols as data symbols, so l_c grows by ``seq`` - the
previous ``seq`` - 1 over the value it would have without the gap (modulo 512). While the
flag is set, the first data symbol whose comb is decided takes l = l_c + d at once and
clears the flag. That symbol carries the flush flag when d != 0. A
mismatch remembered before it is cleared. In manual mode none of this applies and l_c is
the previous l + 1 whatever the gap.

In automatic mode a data symbol taken for a preamble costs only its own cells, because the
next data symbol with a decided comb takes l mod 4 from it at once, with the flush flag when
the count was wrong. A preamble taken for a data symbol is normally released with an
undecided comb. The data symbol after it keeps the counted l mod 4 and the next one is
corrected, so one data symbol carries the wrong scattered-pilot positions into the
estimator. In manual mode the wrong l mod 4 stays until
the next preamble, and a wrong ``MAN_LMOD`` stays until the first preamble.

Descriptor
~~~~~~~~~~

The release descriptor is formed in one clock from the values in the following table.

============== ==========================================================================
Field          Value
============== ==========================================================================
``seq``        ``done_desc.seq``
``lidx``       0 for a preamble, otherwise l as defined below and in the comb check
``preamble``   Result of the vote
``rc_enable``  ``cfg.rc_enable`` in the clock the descriptor is formed
``gi128``      ``done_desc.gi128``
``cpe``        ``loop.cpe`` when ``loop.cpe_valid`` is set in that clock, otherwise 0
``woff``       ``done_desc.woff`` - W (below)
``exponent``   ``done_exponent``
``flush``      1 for the first symbol after the reset or a restart, when ``seq`` is not
               the previous symbol's ``seq`` + 1 (modulo 2^16), or when the comb check
               corrects l (automatic mode only). In automatic mode also when the
               previous symbol was dropped.
============== ==========================================================================

W is the ``done_desc.woff`` of the last descriptor formed with ``flush`` set, this one
included, and 0 after the reset or a restart until then. ``woff`` therefore counts only the
slips since the symbol timeline started. In automatic mode every slip follows the signal
(the walk to the coarse timing, the whole samples of the fast and settling updates and the
slips past the slip limit), so the window stays on the signal while ``done_desc.woff``
grows. The estimator's input derotation takes the slips of ``woff`` out to keep the pilots
of one timeline on one timing reference, and with ``woff`` counted from the timeline start
the channel of the first symbol sits at the back-off B, plus the place of the first path in
its window. At +100 ppm the walk and the fast update slip the window by 6 samples before the
first release, which would otherwise move the channel to delay B + 6 and push an echo near
the end of the guard out of the class-0 band. Manual mode makes no slips, so W and ``woff``
stay 0.

The data symbol index l counts data symbols. The first data symbol after the reset gets
l_c = ``cfg.man_lmod`` in manual mode and l_c = 0 in automatic mode. Each further data symbol gets
l_c = the previous l + 1, modulo 512, so l mod 4 keeps counting when l passes 511. The first
data symbol after a preamble gets l_c = 0. l = l_c unless the comb check corrects it.

Status and events
~~~~~~~~~~~~~~~~~

The status is updated in the clock after each release handshake, as listed in the following
table.

================== ======= ===============================================
Field              Width   Content
================== ======= ===============================================
``lmod``           2       ``lidx`` mod 4 of the last released symbol
``lidx``           9       ``lidx`` of the last released symbol
``preamble_last``  1       The last released symbol was a preamble
``int_cfo``        8       Confirmed integer offset, -m* of the confirming
                           symbols, 0 until confirmed
``int_valid``      1       Integer offset confirmed
================== ======= ===============================================

``acq_events[EV_PREAMBLE]`` pulses for one clock when a preamble descriptor is formed. The
other event bits are 0. A correction of l raises no event of its own. It shows as a jump in
``lidx`` and as the flush of the corrected symbol, which the estimator reports with its FLUSH
event. A separate acquisition event would count the same flush twice in COUNT_FLUSH.

``int_cfo`` and ``int_valid`` reach the status two clocks after the search decision of the
confirming symbol, before its release.

In the clock after each release handshake without a drop, ``cfg_bus.released_seq`` takes the
symbol's ``seq`` and ``cfg_bus.released_any`` is set. Both are cleared only by the reset, so
that the estimator can find the last symbol released before a restart.

Drop rule
~~~~~~~~~

In manual mode every symbol is judged. Symbol s is dropped when
``cfg_bus.fe_status.agc_geared`` is set and ``cfg.man_timing`` + s·(4096 + Ng) < 5120, with
Ng = 32 when ``cfg.gi128`` is set and 64 otherwise, and every other symbol is drained. Only
symbols 0 and 1 can meet the condition. The unit compares only until a symbol with s >= 2
has been decided after the reset, so a sequence number that has wrapped never drops a
symbol. The front end sets ``agc_geared`` at its output 1023, long before the decision of
symbol 0 (front-end section, AGC).

In automatic mode the decision of symbol s is taken in the clock of the descriptor from the
following values, where a comparison "s >= X" means (s - X) mod 2^16 < 2^15:

* judged, when ``cfg_bus.release_open`` is set and s >= ``cfg_bus.release_from`` (F),
* held, when it is judged and not both ``cfg_bus.drain_open`` is set and
  s >= ``cfg_bus.drain_from`` (R),
* ratio low, when the last ratio reported on ``lock`` carries ``seq`` s and is below
  ``cfg.guard_threshold``.

Once a symbol has been judged, every later symbol is judged until the next reset or restart,
and once a symbol has passed R, every later symbol passes it, so the half-range
comparison does not matter in a long run. A symbol is drained when it is judged, not held
and its ratio is not low. Every other symbol is dropped: ``release_bus.drop`` is set with
``release_bus.valid``, and the FFT engine frees the result without draining it.

Every symbol that is not stale updates l, the remembered mismatch and the sequence number as
a drained one does. A symbol that is not judged, or that is judged, not held and has a low
ratio, also sets the remeasure flag. A held data symbol leaves it as it is. A dropped symbol
raises no PREAMBLE event and does not change the status. In automatic mode it also sets the
flush flag of the next symbol.

The sequencer changes ``release_open``, ``release_from``, ``drain_open`` and ``drain_from``
only at boundaries, and the pass of symbol s lies between b_(s+1) and b_(s+2), so the
decision is defined by s alone. The ratio of s arrives long before the decision (section
`Latency bounds`_ of the automatic acquisition).

Restart of the unit
~~~~~~~~~~~~~~~~~~~

``cfg_bus.restart`` clears the acquisition state as the reset does: l, the remembered
mismatch, the known sequence number, the remeasure flag (set), the integer search and its
result, and the status. A pass in progress is not cut, because the FFT engine waits for its
release.

A symbol framed before the restart belongs to the old run. In automatic mode every pass
that is running at the restart, or that starts while ``cfg_bus.run_framed`` is 0, is such a
symbol, because the new run frames its first symbol long after the old symbols have left
the FFT engine. Its pass runs to the end without a search, the symbol is dropped with
``release_bus.stale`` set, and it changes none of the state above, so the new run starts
exactly as after the reset. The top level keeps a stale release away from the tracking loop,
which was restarted with the sequencer and takes no decision for a symbol of the old run.

Lock report
~~~~~~~~~~~

With every release handshake of a judged symbol, drained or dropped, ``lock.sym_valid`` pulses
with the symbol's ``seq``, preamble flag, guard, CPE and its ``loop.cpe_valid``, whether its
comb was decided and whether the decided comb equals the released l mod 4. In manual mode
every symbol is judged.

The unit keeps its own copy of the last ratio report on ``lock`` (``ratio_valid``,
``ratio_seq`` and whether ``ratio`` is below the threshold) for the drop rule. The copy is
cleared by the reset and by ``cfg_bus.restart``.

Integer offset search
~~~~~~~~~~~~~~~~~~~~~

The search tests the hypotheses m = -50 to +50, where m is the offset in carriers of the
received signal above its nominal position. It uses the n list entries of the pass, in list
order, with span indices c_0 to c_(n-1). For pilot i the unit reads the 105 bins
(c_i + d + 2296) mod 4096 for d = -52 to +52 in ascending order, one probe per clock, and
forms the exact powers P_i(d) = I^2 + Q^2. A pilot passes hypothesis m when

.. math::

   512 \cdot P_i(m) > T \cdot \big(P_i(m - 2) + P_i(m + 2)\big)

with T = ``cfg.preamble_threshold`` as in the preamble vote. The vote count of m is
V_m = the number of pilots that pass it (0 to 32).

Decision. With V_max the largest count, m* the lowest m with V_m = V_max, and V_2 the
largest V_m over the hypotheses with abs(m - m*) >= 2, the symbol is decided when

.. math::

   V_{max} \ge 8 \quad \mathrm{and} \quad V_{max} > 2 \cdot V_2

and undecided otherwise. The decided hypothesis is m* - 1 when m* > -50 and
2·V_(m*-1) >= V_max, and m* otherwise. A pass with no pilot is undecided.

Confirmation. A decided symbol confirms the offset when the previous searched symbol
decided the same m* and the symbol's ``seq`` is the previous ``seq`` + 1. Then
``int_cfo`` = -m* and ``int_valid`` = 1, and the search stops until the next reset or
restart. Otherwise the symbol's result replaces the remembered one.

Powers are independent of the timing and of the common phase, so the search works before
either is corrected. Each pilot gives at most one vote to each hypothesis whatever its
power, so an ingress tone on one bin (continual pilot 96, for example) changes at most one
vote per hypothesis. The pilots of table 21.63 are multiples of 6 apart and never closer
than 24 carriers, so at most three of them lie in any 105-bin read range.

The true hypothesis gets a vote from nearly every pilot, whereas a wrong one gets the votes
of pilots that meet data, about one in six at T = 3.0 for cells of random power. Random
data or noise therefore gives counts near n/6 with a second largest close to the largest,
which fails the ratio test, and a signal offset by 51 or more carriers looks like data to
every hypothesis. Both are never decided, and the CFO state times out.

Every symbol that the search sees was framed at b_0 or later, so the fractional offset is
already removed from it and the signal sits on whole carriers, up to the error of the
fractional estimate. The search relies on this. At a residual offset of half a carrier the
transform spreads each pilot over many bins, with about 0.4 of its power in each of the
two nearest ones, and every data carrier leaks into the bins around it in the same way.
Then no hypothesis passes the ratio test on any symbol, and every symbol is undecided. A
true offset of an integer and a half carriers is therefore found only because the
fractional estimate of plus or minus half a carrier moves the signal onto whole carriers
first.

When the power of a pilot is found in two adjacent bins, V_m and V_(m+1) can both be large.
V_2 leaves out the neighbour of m*, and the step to m* - 1 picks the lower of the two, so
such a symbol decides the lower hypothesis every time. The comparison against the bins two
away rather than the adjacent ones is chosen for this case.

Timing. The reads of pilot i follow those of pilot i - 1 without a gap. The 101 vote counts
are held in a ring of registers that turns by one with every pass result, so each pilot
adds to them in hypothesis order without an addressed write. The decision scans the ring
twice, once for V_max and m* and once for V_2 and V_(m*-1). The search takes n·105 + 212
clocks from its start to its decision (3,362 clocks for 30 pilots), and one clock for an
empty list.

Verification
~~~~~~~~~~~~

The unit tests in ``dv/acq`` drive the unit with a testbench model of the probe port, the
done and release handshake and the pilot list, with the bound checker ``cpd_acq_chk`` on.
The bins are uniform random data. On a symbol with continual pilots the window's CPs inside
[Kmin, Kmax] are boosted by 7/3. On a symbol with scattered pilots the carriers of its comb
inside the window and [Kmin, Kmax] are boosted by 7/3, and the next comb is boosted on every
other span carrier, so a probe outside the signal would be seen. The testbench computes the
expected vote and comb from the rules above, using absolute carrier numbers, and from them the
whole descriptor of every symbol. It also checks that every bin is read exactly as often as the
rules require. The scenario tests check, in addition, that every data symbol outside the
damaged ones leaves with the l mod 4 it was sent with. The results are in the following table.

=========================== ============================================================
Test                        Checks
=========================== ============================================================
``acq_release``             Descriptor of every symbol, ``lidx`` from ``man_lmod`` across
                            two preambles, ``flush`` after reset, after a gap and across
                            the 16-bit wrap, CPE capture, status, every pilot beat.
                            Every test checks ``released_seq`` and ``released_any``
                            after each symbol.
``acq_ingress``             A tone about 18 dB above the mean data power on the first
                            pilot of preambles and data symbols. No decision changes.
``acq_flow``                Random list gaps, ``ready`` held off, lists of 0 to 30
                            pilots, a reset in mid-pass and a pass from the first clocks
                            after it.
``acq_sp_wrong_l_gi64``     Automatic mode. A data symbol without CPs taken for a
                            preamble, for offsets 1, 2 and 3 at GI 1/64. The next
                            symbol is corrected with ``flush``, later symbols are
                            right without a flush.
``acq_sp_wrong_l_gi128``    The same at GI 1/128.
``acq_sp_missed_preamble``  Automatic mode. A preamble that keeps its CPs is released as
                            a data symbol with an undecided comb. Offsets 2 and 1
                            are corrected on the second symbol after it, offset 0 needs
                            no correction. Offset 3 follows a preamble directly and is
                            corrected on the first symbol after it.
``acq_sp_ingress``          Automatic mode. A full-scale tone on one grid carrier of
                            another comb, at 1/8 of the normal signal level, on 16
                            symbols. No decision changes, while a plain power sum per
                            comb would pick the tone's comb on every one of them.
``acq_sp_noise``            Automatic mode. Symbols with CPs but no scattered pilots are
                            undecided and keep the counted l. A comb one step ahead in
                            60 % of the groups fails the ratio test. A mismatch pair
                            after a missed preamble, broken by an undecided symbol, is
                            not acted on. After a sequence gap l is counted over the
                            gap and set from the first decided comb.
``acq_sp_geometry``         Eight windows (``window_start`` mod 96 of 0, 5, 40, 48,
                            64, 85 and two random), Kmin and Kmax inside and outside
                            the window, a 181-carrier signal below the vote minimum and a
                            signal outside the window, in manual mode with ``man_lmod``
                            0 to 3 and 0 to 3 again.
``acq_int``                 The search alone on 63 symbols from ``dv/acq/int_model.py``,
                            which computes every decision and confirmation from the
                            rules above: offsets -50, 0, +50 and three others found and
                            confirmed, a preamble and a sequence gap between decided
                            symbols, offsets of +-51, 52 and -60 and twelve signal-free
                            symbols never accepted, an ingress tone on CP 96 with the
                            signal at 0, 7 and -18, each pilot's power split equally
                            over two adjacent bins at 0, -50 and 49 and decided low, a
                            four-pilot list and an empty one. Every read
                            address and the decision time are checked.
``acq_drop_restart``        Automatic mode. Symbols dropped before FRAME with the search
                            confirming on them, release from ``release_from``, the
                            flush of the first released symbol, l taken from the comb
                            at once, two restarts that clear the status, the stale
                            flag of the old run's symbols, and ``release_from``
                            compared across the 16-bit wrap.
``acq_hold_ratio``          Automatic mode. Symbols judged and held back between F and
                            R, a spoiled symbol among them whose preamble vote sets
                            the remeasure flag, a missed preamble whose mismatch needs
                            the two-symbol confirmation because a held data symbol
                            sets no flag, the flush of the first symbol drained at R,
                            ratios one below and at the threshold, a ratio report for
                            another symbol, three preambles and a data symbol with
                            ratio 0 followed by l taken from the comb at once, R far
                            behind after a long run, a restart that clears the ratio
                            copy, and manual mode with ratio 0. Every judged symbol must
                            give a lock report (9 held, 6 dropped for the ratio).
``lock_detect``             The lock detectors alone on 4,408 symbols from
                            ``dv/acq/lock_model.py``: 40 settings of the thresholds and
                            counts (0 included), ratios for other symbols, missing
                            CPEs, single preambles, preamble runs of 1 to 40 judged by
                            their ratio and their length (285 preambles beyond the run
                            limit, 11 frame unlocks inside a run), sequence gaps and
                            restarts. Flags and the phase error are compared after
                            every symbol.
``acq_vote_qam4096``        Manual mode, ``ACQ_THRESH.PREAMBLE`` at its reset value.
                            Both neighbours of 17 of the 30 pilots of a data symbol
                            are 4096-QAM corner points (+-47, +-47) of power 1.62.
                            The rule votes a preamble at 4.0, and the symbol must
                            leave as a data symbol.
``acq_sp_manual``           Manual mode. ``man_lmod`` 2 above the sent l for six data
                            symbols, then a data symbol without CPs taken for a
                            preamble followed by five data symbols. Every confirmed
                            mismatch (five) is held without a correction or a flush, and
                            the preamble after them brings l back in step.
=========================== ============================================================

In automatic mode every test also models the integer search, the drop rule, the
remeasure flag and the lock report, and checks them on every symbol. The tests other than
``acq_drop_restart`` and ``acq_hold_ratio`` run with R = 0 open and send no ratio. The guard is random
per symbol where the table names none. Every test prints the pass
length as ``FIGURE acq_probe_pass_clocks_gi64`` and ``_gi128`` and the decision statistics
of its symbols (``acq_sp_votes_win_min``, ``acq_sp_votes_second_max`` and
``acq_sp_undecided_ratio_max``). ``acq_sp_corrections`` counts the corrections and
``acq_sp_held_mismatches`` the confirmed mismatches that manual mode left alone, and
``acq_search_pass_clocks`` the longest pass with a search (3,794 clocks at GI 1/64). A bound
assertion checks that no correction happens in manual mode. Timing against a real FFT
engine and pilot generator is not tested here.
