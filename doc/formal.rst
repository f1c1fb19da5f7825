=====================================
Coping-Demod formal proofs
=====================================

.. sectnum::

Proof setup
-----------

The proofs cover the properties that simulation reaches least easily: the order and
completeness of the cell stream through the formatter buffer, the hold of the AXI4-Stream
output register, the S0 arbitration bounds and the ownership of the three FFT buffers. They run
in SymbiYosys with ``make formal``, which is part of ``make ci``. It prints one ``PROOF`` line
per proof with its result, depth and run time, then the number passed and failed, the total
time and a closing line ``formal PASS`` or ``formal FAIL``. Only the SymbiYosys status PASS
counts as a pass. FAIL, UNKNOWN (an undecided induction), ERROR, a missing status file and a
time-out (900 s per proof, solvers included) fail the run and make it exit non-zero.

Each proof instantiates the unit under a harness ``formal/cpd_<unit>_formal.sv`` with flat
ports, so the Yosys ``read_slang`` frontend reads it without interface ports on the top. Every
property is a clocked assertion of one expression. History and counting are done in explicit
harness registers, and the environment is constrained by assumptions of the same form. The
harness reads internal signals of the unit by hierarchical name for the induction lemmas and for
the RAM coupling described below. The first clock is in reset, which is the only use of an
initial value.

The RAM wrapper ``cpd_ram_sp`` is replaced by the model ``formal/cpd_ram_sp.sv``. It stores only
the word at ``watch_addr``, an unconstrained constant, and returns an unconstrained word for a
read of any other address. A proof over the model therefore holds for the real RAM at every
address. With ``CPD_FORMAL_RAM_FREE`` defined the model stores nothing and every read is
unconstrained, which cuts the datapath off from the control proofs. The formatter keeps its
full 4,096-entry buffer and 12-bit pointers, so the unbounded proofs include the pointer wrap.

Results
-------

The table lists every proof run by ``make formal``. Each proof runs as one process. The whole
target took 115 to 137 s on a machine whose eight cores were shared with other simulation and
synthesis jobs, and fmt_order took up to four minutes under heavier load.

.. list-table::
   :header-rows: 1
   :widths: 12 38 16 18 8 8

   * - Proof
     - Properties
     - Engine
     - Depth
     - Result
     - Time
   * - fmt_axis
     - Output register holds TVALID and the payload until TREADY, across datapath resets. No
       new beat during the datapath reset. TUSER[47:45] is zero.
     - abc pdr
     - Unbounded
     - Pass
     - 3 s
   * - fmt_order
     - Every fresh beat has a kept cell behind it and the count in flight stays within
       4,101. The tracked cell leaves at its own position with its TDATA, carrier index,
       weight and TLAST.
     - smtbmc yices
     - k-induction, k = 4
     - Pass
     - 58 s
   * - fmt_tags
     - As fmt_order with the real RAM, adding the sequence number and preamble flag of
       TUSER.
     - smtbmc bitwuzla
     - Bounded, 14 clocks
     - Pass
     - 43 s
   * - regs_s0
     - Grants only with a request, one grant per clock, response two clocks after the
       grant. Arriving stream granted by its second clock. Emitted stream granted by its
       second clock in a run with the arriving stream idle. APB access done within 5 clocks.
     - abc pdr
     - Unbounded
     - Pass
     - 3 s
   * - pilot_s0
     - A class stream holds its S0 ``req`` and ``addr`` until ``gnt`` and keeps at most four
       words requested or buffered.
     - smtbmc yices
     - k-induction, k = 6
     - Pass
     - 3 s
   * - fft_owner
     - Buffer roles are a permutation. The input writes only the fill buffer, the transform
       touches the result and scratch buffers only while busy, result reads hit only the
       held or draining result, and no buffer has two users in one clock.
     - smtbmc yices
     - k-induction, k = 12
     - Pass
     - 3 s
   * - fft_drain
     - With ``cells.ready`` held high a released result spends at most 3,603 clocks in the
       drain state.
     - smtbmc yices
     - k-induction, k = 12
     - Pass
     - 2 s

Every property above also exists as a concurrent assertion in the unit's bound checker and
runs in the unit and top-level simulations. The table gives the checker assertions.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Proof
     - Checker
     - Assertions
   * - fmt_axis
     - ``cpd_fmt_chk``
     - ``a_beat_held``, ``a_idle_in_reset``, ``a_user_pad``
   * - fmt_order, fmt_tags
     - ``cpd_fmt_chk``
     - ``a_beat_order`` (queue of expected beats), ``a_level_bound``, ``a_occupancy``
   * - regs_s0
     - ``cpd_regs_chk``
     - ``a_grant_with_request``, ``a_one_grant``, ``a_arrive_latency``, ``a_emit_latency``,
       ``a_arrive_wait``, ``a_emit_idle_wait``, ``a_s0_wait_bound``
   * - pilot_s0
     - ``cpd_pilot_chk``
     - ``a_s0_held`` and the word bound of each stream
   * - fft_owner
     - ``cpd_fft_chk``
     - ``a_roles_distinct``, ``a_fill_owner``, ``a_xform_owner``, ``a_result_owner``,
       ``a_buffer_once``
   * - fft_drain
     - ``cpd_fft_chk``
     - ``a_drain_bound``

Cell formatter
--------------

The environment drives arbitrary cells, class codes, descriptors, TREADY, hard reset and
datapath reset, with these constraints:

* The first clock is in the hard reset, and the datapath reset is low whenever the hard reset
  is.
* A valid cell carries ``first`` exactly at span 0 and ``last`` exactly at span 3599, and
  symbols are framed, so a first cell follows a last cell.
* ``window_start`` changes only while the datapath is in reset.

The harness selects the kept cells on its own, from the preamble flag of the symbol
descriptor, the window and the class. A beat still presented when the datapath reset starts is
stale. It leaves when taken but is not counted against the cells kept after the reset.

Order is proved with a tracked cell. The tracked cell is the kept cell whose TDATA equals an
unconstrained constant, and it is assumed unique within a reset epoch. When it is accepted the
harness records the number of beats still owed, and it checks the beat that leaves when that
count reaches zero. Because the choice of cell is free, this covers every position, so a lost,
duplicated or reordered cell is found. In the RAM model the first write of the tracked cell is
assumed to land on ``watch_addr``, which again covers every address. The induction lemmas
locate the tracked cell in the output register, the read-out FIFO, the read in flight, the
RAM or the hand, and tie the harness count to the unit's level, pointers and FIFO count.

The sequence number and preamble flag in TUSER come from the symbol tag FIFO, which is popped by
the ``last`` bit read back from the RAM. The RAM model returns unconstrained bits for the
untracked words, so these fields are checked only in fmt_tags, which uses the real RAM. To keep
that run short the payload is narrowed to one data bit and a four-bit sequence number.

S0 arbitration
--------------

The readers may request at any time but hold ``req`` and ``addr`` until ``gnt`` while the
datapath is out of reset. An APB access holds its request and fields until ``apb_done`` and is
followed by one clock without a request, as the register file produces. The emitted stream
yields to the arriving stream by design, so its wait is counted only over a run of clocks in
which the arriving stream is idle. Its wall-clock bound then follows from the request rate of
the arriving stream.

The pilot_s0 proof shows that the reader of a class stream (``cpd_pilot_walk``) holds its
request as assumed above. Its harness grants only a request, answers two clocks after the grant
and leaves every other input of the stream unconstrained. Its lemmas tie the words still to be
requested, in flight and buffered to the rest of the span from the current bit.

FFT buffers
-----------

The input samples, probe requests, release handshake and ``cells.ready`` are unconstrained, and
every RAM read returns an unconstrained word. The lemmas tie the transform sequencer, the eight
butterfly pipeline stages and the drain credits to the result state. The drain bound of 3,603
clocks is reached in simulation (``fft_tone``), so it is tight.

Not covered
-----------

The following are outside the proofs:

* fmt_tags is bounded at 14 clocks. It covers a few short symbols but not the wrap of the
  eight-entry tag FIFO, which is covered only by simulation.
* No wall-clock bound is proved for the emitted S0 stream, because it depends on the arriving
  stream's request pattern.
* The FFT proofs say nothing about the data. Arithmetic is checked by the bit-true unit
  tests.
* The drain bound assumes ``cells.ready`` stays high for the whole drain.
