Cell formatter datapath
-----------------------

The cell formatter takes the equalized cells of whole symbols, keeps the ones
that leave the block, tags them and sends them out on the AXI4-Stream master.
A 4,096-entry elastic buffer between the two sides absorbs output
backpressure. Input and output each move one cell per clock.

Ports
~~~~~

The ports of ``cpd_fmt`` are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Use
   * - ``clk``
     - input
     - 1
     - Clock
   * - ``rst_n``
     - input
     - 1
     - Hard reset, synchronous, active low, clears everything
   * - ``dp_rst_n``
     - input
     - 1
     - Datapath reset, clears everything except the output register
   * - ``cfg_bus``
     - ``cpd_cfg_if.fmt``
     -
     - ``window_start`` in, ``fmt_status`` and ``fmt_events`` out
   * - ``cells``
     - ``cpd_eqc_if.snk``
     -
     - Equalized cells, one symbol after another
   * - ``m_axis_tvalid``
     - output
     - 1
     - Beat valid
   * - ``m_axis_tready``
     - input
     - 1
     - Beat taken
   * - ``m_axis_tdata``
     - output
     - 32
     - Cell value
   * - ``m_axis_tuser``
     - output
     - 48
     - Weight, carrier, symbol count and preamble flag
   * - ``m_axis_tlast``
     - output
     - 1
     - Last beat of a symbol

Cell selection
~~~~~~~~~~~~~~

Input cells arrive in symbol order, each symbol from its ``first`` cell
(span 0) to its ``last`` cell (span 3599). The descriptor is read on the
``first`` cell only. A cell is kept by the following rule and dropped
otherwise.

* Data symbol (``desc.preamble`` = 0): the cell's class is ``CLS_DATA``.
* Preamble symbol: the cell lies in the tuning window (span 96 to 3503),
  whatever its class.

A data symbol with no kept cell sends nothing, not even a beat with
``m_axis_tlast``.

Output beat
~~~~~~~~~~~

Every kept cell leaves as one beat, in input order, with the fields given in
the following table. The carrier index is k = ``window_start`` - 96 + span.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``tdata[15:0]``
     - I, from ``cells.i``
   * - ``tdata[31:16]``
     - Q, from ``cells.q``
   * - ``tuser[7:0]``
     - ``cells.weight``
   * - ``tuser[27:8]``
     - Absolute carrier index k
   * - ``tuser[43:28]``
     - ``desc.seq`` of the symbol
   * - ``tuser[44]``
     - ``desc.preamble`` of the symbol
   * - ``tuser[47:45]``
     - Zero

``m_axis_tlast`` is set on the last kept cell of each symbol. The values are
passed through unchanged, so the formatter adds no arithmetic to the cell
path.

Elastic buffer
~~~~~~~~~~~~~~

Kept cells are written to two single-port banks of 2,048 x 64 bits, even
entries in one and odd entries in the other. Writes take priority on a bank
conflict, and the read then moves to the following clock, after which reads
and writes use opposite banks while both keep moving. Each entry holds I, Q,
weight, span and a last flag. The sequence number and preamble flag of each
symbol are held in an eight-entry tag FIFO, written with the symbol's first
kept cell and freed when its last kept cell is read.

The youngest kept cell is held in one register until the next kept cell or the
end of its symbol shows whether it is the last one. The register is written
to the buffer on the clock after the symbol ends, so TLAST costs no extra
clock per cell or per symbol. Reads go through a four-entry FIFO ahead of the
output register. The latency from an accepted cell to its beat therefore
depends on when the next kept cell or the end of the symbol arrives.

The input stalls (``cells.ready`` low) only in the following cases.

* The buffer entries plus the held cell reach 4,096.
* The tag FIFO holds eight symbols, which needs symbols of very few kept
  cells.
* Either reset is asserted.

The status fields are given in the following table.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``fmt_status.level``
     - Buffer entries written and not yet read, 0 to 4,096 (the held cell and
       the read-out FIFO are not counted)
   * - ``fmt_status.fill_lo``
     - ``level`` < 2,048

``fmt_events[EV_SYMBOL]`` pulses for one clock, in the clock after a beat with
``m_axis_tlast`` high and ``tuser[44]`` low is taken. A data symbol with no kept
cell gives no pulse, and preamble symbols give none.

Resets
~~~~~~

The output register (TVALID, TDATA, TUSER, TLAST) is cleared only by
``rst_n``. While ``dp_rst_n`` is low the rest of the formatter is cleared,
``cells.ready`` is low and the output register loads nothing. A beat that is
presented when the datapath reset starts stays valid and unchanged until it is
taken, after which TVALID falls. The held beat can therefore be taken in the
first clock after the reset ends. The rest of a symbol cut by the datapath
reset is lost, so that symbol ends without TLAST and the next beat belongs to
the first symbol after the reset. TLAST is low whenever TVALID is low.

The event register is cleared only by ``rst_n``, like the output register. A
held beat that ends a data symbol and is taken during the datapath reset
therefore still raises ``EV_SYMBOL``, and the register file counts it because
its counters run through the datapath reset. Symbols that were still in the
buffer when the reset started raise no event.

Verification
~~~~~~~~~~~~

The testbench ``tb_cpd_fmt`` compares every beat with a model built from the
rules above, with the bound ``cpd_fmt_chk`` invariants and the stream checker
``cpd_axis_chk`` running. Every test also compares the number of
``EV_SYMBOL`` pulses with the number of data-symbol TLAST beats taken. The
tests are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``fmt_basic``
     - Mixed symbols, one data symbol with no kept cell, descriptor noise on
       cells other than the first, symbol event count
   * - ``fmt_random_bp``
     - Ready high on 50% of clocks, symbols back to back
   * - ``fmt_low80_random``
     - Ready low on 80% of clocks at random, one symbol per 33,280 clocks,
       no input stall allowed
   * - ``fmt_low80_fixed``
     - Ready high on one clock in five, all-data symbols, no input stall
       allowed
   * - ``fmt_long_stall``
     - Ready low for 40,000 clocks while a second symbol arrives
   * - ``fmt_soft_reset``
     - Datapath reset with TVALID high and TREADY low, beat taken in the first
       clock after the reset, twice
   * - ``fmt_hard_reset``
     - Hard reset in mid-traffic, twice
   * - ``fmt_sparse``
     - Symbols of a few kept cells that fill the tag FIFO
   * - ``fmt_soft_reset_events``
     - Three one-cell data symbols behind TREADY low, datapath reset, the held
       TLAST beat taken during the reset, one event for the three symbols

Timing closure and gate-level simulation have not been run.
