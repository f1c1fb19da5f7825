Probe pass and release datapath
-------------------------------

When the FFT engine finishes a transform it holds the result for a probe pass before the
drain. The acquisition unit fetches the window's continual-pilot list from the pilot
generator, reads each pilot bin and its two neighbours through the probe port, streams the
pilot values to the tracking loop, and decides by a vote whether the symbol is a preamble.
It then releases the symbol to the drain with its full descriptor. The pass takes three
clocks per pilot plus a fixed overhead, about 113 clocks for a window with 30 pilots.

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
5. After the last vote the unit waits ``CPE_WAIT`` (8) clocks for the loop's CPE, forms the
   descriptor and raises ``release_bus.valid``. The valid stays high with a constant
   descriptor until ``release_bus.ready``.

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

   \mathrm{pass} \iff 512 \cdot P_b > T \cdot (P_{b-1} + P_{b+1})

where T is ``cfg.preamble_threshold`` read as unsigned Q8.8. The products are exact (45 and
53 bits). With n pilots in the list and m of them passing, the symbol is a preamble when
n > 0 and 2m < n. A list with no pilot gives a data symbol.

Each pilot has one vote whatever its power, so a single strong tone (ingress on continual pilot
96, for example) adds one vote and cannot turn a preamble into a data symbol. A threshold of
3.0 (0x0300) lies between the 49/9 power ratio of a continual pilot to unit-power data and the
ratio near 1 of an ordinary cell.

Descriptor
~~~~~~~~~~

The release descriptor is formed in one clock from the values in the following table.

============== ==========================================================================
Field          Value
============== ==========================================================================
``seq``        ``done_desc.seq``
``lidx``       0 for a preamble, otherwise l as defined below
``preamble``   Result of the vote
``rc_enable``  ``cfg.rc_enable`` in the clock the descriptor is formed
``gi128``      ``done_desc.gi128``
``cpe``        ``loop.cpe`` when ``loop.cpe_valid`` is set in that clock, otherwise 0
``woff``       ``done_desc.woff``
``exponent``   ``done_exponent``
``flush``      1 for the first symbol after the reset, or when ``seq`` is not the previous
               symbol's ``seq`` + 1 (modulo 2^16)
============== ==========================================================================

The data symbol index l counts data symbols. The first data symbol after the reset gets
l = ``cfg.man_lmod`` in manual mode and l = 0 otherwise. Each further data symbol gets the
previous l + 1, modulo 512, so l mod 4 keeps counting when l passes 511. The first data
symbol after a preamble gets l = 0.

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
``int_cfo``        8       0, no integer offset search in this release
================== ======= ===============================================

``acq_events[EV_PREAMBLE]`` pulses for one clock when a preamble descriptor is formed. The
other event bits are 0.

The integer-offset search and the scattered-pilot phase measurement are not in this release.
Both will run on the held result between the vote and the release.

Verification
~~~~~~~~~~~~

The unit tests in ``dv/acq`` drive the unit with a testbench model of the probe port, the
done and release handshake and the pilot list, with the bound checker ``cpd_acq_chk`` on.
The bins are uniform random data with the list's pilots boosted by 7/3 on data symbols and
left as data on preambles. The expected vote is computed from the rule above and must also
agree with the symbol's true kind. The results are in the following table.

=================== ====================================================================
Test                Checks
=================== ====================================================================
``acq_release``     Descriptor of every symbol, ``lidx`` from ``man_lmod`` across two
                    preambles, ``flush`` after reset, after a gap and across the 16-bit
                    wrap, CPE capture, status, every pilot beat. Pass length 113 clocks.
``acq_ingress``     A tone about 18 dB above the mean data power on the first pilot of
                    preambles and data symbols. No decision changes.
``acq_flow``        Random list gaps, ``ready`` held off, lists of 0 to 30 pilots, a reset
                    in mid-pass and a pass from the first clocks after it.
=================== ====================================================================

Timing against a real FFT engine and pilot generator is not tested here.
