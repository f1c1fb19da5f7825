Pilot reference generator datapath
----------------------------------

The pilot reference generator tells the estimator, for every carrier of the
3,600-carrier processing span, which class the cell belongs to and, for a
pilot, the sign of its reference value. It builds a table of the reference
sequence r_k for the span once after the datapath reset, then answers symbol
requests on two independent class streams. One stream follows the drain of the
arriving symbol and the other the symbol being emitted, which is three symbols
older in two-dimensional mode. A third output lists the window's continual
pilots for the acquisition probe pass.

Span index s = 0 to 3599 is absolute carrier k = k0 + s with
k0 = ``cfg.window_start`` - 96. The tuning window is s = 96 to 3503.

Ports
~~~~~

The ports of ``cpd_pilot`` are listed in the following table. Every unit
port is a SystemVerilog interface modport.

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``clk``
     - input
     - Clock
   * - ``rst_n``
     - input
     - Datapath reset, synchronous, active low
   * - ``cfg_bus``
     - ``cpd_cfg_if.pilot``
     - Window, Kmin, Kmax and notches in, status and events out
   * - ``arrive``
     - ``cpd_class_if.gen``
     - Class stream of the symbol being drained
   * - ``emit``
     - ``cpd_class_if.gen``
     - Class stream of the symbol being emitted
   * - ``s0_arrive``
     - ``cpd_s0_if.reader``
     - S0 reads for the arrive stream
   * - ``s0_emit``
     - ``cpd_s0_if.reader``
     - S0 reads for the emit stream
   * - ``cplist``
     - ``cpd_cplist_if.gen``
     - Continual-pilot list

Reference sequence
~~~~~~~~~~~~~~~~~~

The reference of (21.47) is built from two sequences. Sequence w comes from
x^10 + x^3 + 1 with w_n = w_(n-7) xor w_(n-10) and starts 1, 1, 1, 1, 1, 1,
1, 1, 1, 1, 0, 0. Sequence w' comes from x^11 + x^2 + 1 with
w'_n = w'_(n-9) xor w'_(n-11) and starts with eleven ones followed by 0, 0.
Its period is 2047.

For every carrier k that is a multiple of 6,

* w^P_k = w'_(k mod 2047) xor w_i with i = (k mod 3408) / 6,
* r_k = w^P_k when k mod 3408 = 0,
* r_k = r_(k-6) xor w^P_k otherwise.

A pilot on a carrier that is not a multiple of 6 (an edge pilot) takes r of
the multiple of 6 below it. A pilot value is +7/3 for r_k = 0 and -7/3 for
r_k = 1. The class streams carry r_k as ``sign``.

The table holds 601 bits, entry j being r of carrier 6 * (floor(k0 / 6) + j).
After the reset the generator finds the residues of k0 by shift and subtract,
steps w' from its start to index B mod 2047 (B is the multiple of 3408 at or
below k0), and then walks the chain from B in steps of 6 carriers, storing
from floor(k0 / 6) on. The build takes at most 3,240 clocks. Until it
completes, ``pilot_status.ready`` is low and no symbol request is accepted.
A one-clock pulse on ``pilot_events[EV_PILOTS_RDY]`` marks completion.

Cell classes
~~~~~~~~~~~~

Each span carrier of a data symbol gets exactly one class, the first rule
that matches in the following table. Dx is 12 for a request with
``req_gi128`` = 0 and 24 otherwise, lmod is ``req_lmod``, and notch n is
counted only while ``notch[n].enable`` is set.

.. list-table::
   :header-rows: 1

   * - Class
     - Rule
     - Sign
   * - ``CLS_MARGIN``
     - s < 96 or s > 3503
     - r_k at a margin pilot, else 0
   * - ``CLS_NULL``
     - k < Kmin, k > Kmax, or start <= k <= stop of a notch
     - 0
   * - ``CLS_EDGE``
     - k = Kmin, k = Kmax, k = start - 1 or k = stop + 1 of a notch
     - r_k
   * - ``CLS_CP``
     - k mod 3408 is in table 21.63
     - r_k
   * - ``CLS_SP``
     - k mod (4 * Dx) = Dx * lmod, by (21.48)
     - r_k
   * - ``CLS_RESERVED``
     - ``req_rc_enable`` = 1, k mod 27264 >= Dx * lmod and S0 entry (k mod 27264) - Dx * lmod is 1, by (21.49)
     - 0
   * - ``CLS_DATA``
     - any other carrier
     - 0

The tuning window's own border is not an edge position, so s = 96 and
s = 3503 carry a pilot only when another rule makes them one.

The margin rule comes first, so the formatter drops every margin cell, but the
estimator uses the pilots of the margins where the signal continues past the
window. A margin cell is a margin pilot when it is not ``CLS_NULL`` by the
rule above and the ``CLS_EDGE``, ``CLS_CP`` or ``CLS_SP`` rule holds for it.
Its ``sign`` is then r_k, exactly as for the same pilot inside the window.
Kmin, Kmax and notch borders that lie in a margin are therefore margin pilots.
The generator knows nothing of preamble symbols, and the estimator ignores the
class of their cells.

Class streams
~~~~~~~~~~~~~

A symbol request is accepted on ``req_valid`` and ``req_ready`` together
with ``req_lmod``, ``req_gi128`` and ``req_rc_enable``. The stream then
delivers 3,600 entries in span order (``span`` = 0 to 3599, ``last`` on
3599) with ``valid`` and ``ready``, one per clock while ``ready`` is high.
The next request is accepted once the last entry of the current one has been
generated. The two streams share only the reference table and never wait for
each other.

Each stream has a four-entry output FIFO, so ``ready`` reaches no logic
beyond the FIFO pointers. With ``req_rc_enable`` set, the stream reads S0
words through its own ``cpd_s0_if`` port, starting at word a / 32 with
a = ((k0 mod 27264) - Dx * lmod) mod 27264 and continuing upwards, wrapping
from word 851 to word 0. It reads exactly the words that hold the span's 3,600
entries (113 or 114) and keeps up to four words requested or buffered, so a
stream waits on S0 only for its first word or when grants stop for more than
about 90 clocks. A request holds ``req`` and ``addr`` until ``gnt``. No S0
read is made with ``req_rc_enable`` clear. The entries read for carriers with
k mod 27264 below Dx * lmod are discarded, because (21.49) gives such a
carrier a negative entry, which lies in no S0.

Continual-pilot list
~~~~~~~~~~~~~~~~~~~~

A pulse on ``cplist.start`` asks for one pass of the list. The pass delivers
every continual pilot inside the tuning window that is not ``CLS_NULL``, in
ascending span order, with its ``span`` and ``sign`` and with ``last`` on the
final entry. A continual pilot on an edge position is listed. A window with
no such pilot gives one entry with ``empty`` and ``last`` set. A start that
arrives during a pass, or before the table is ready, gives a pass once the
table is ready and the current pass has ended. The list is recorded during
the table build, so its first entry is presented within three clocks of the
start.

Limits
~~~~~~

The window must satisfy 96 <= ``window_start`` and
``window_start`` + 3503 < 2^20. The window, Kmin, Kmax and notch fields are
read continuously and must change only while the datapath is in reset.

Verification
~~~~~~~~~~~~

The test ``pilot_classes`` runs ten windows, including windows across a 3408
and a 27264 boundary, Kmin, Kmax and notch borders inside both span margins,
a span across two 3408 boundaries, span origin 0, a window near the top of
the carrier range, overlapping notches, notches next to Kmin, Kmin and Kmax
inside the window and on its border, and a datapath reset in the middle of
both streams. Each window gets eight requests on each stream at once,
covering every lmod, both guards and the reserved-cell enable on and off,
with random ``ready`` and random S0 grants. A NumPy model written from
(21.47) to (21.49) checks every entry, every bit of the reference table, the
listed starts and period of both sequences, and every list pass. The test
``pilot_random`` does the same for six random windows with random Kmin, Kmax
and notches. The test ``pilot_s0_wrap`` runs three windows without notches in
which a multiple of 27264 falls at window carrier 1000, at the window start and
56 carriers below it, with the top three S0 words set, so every entry that a
wrap of (21.49) would read is 1. The assertions of ``cpd_pilot_chk`` run in
all three tests. Timing closure has not been run.
