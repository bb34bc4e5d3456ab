Known issues
============

Each line names a missing feature, a failing test or a missed target, with
its reason. A release has none of the first two kinds.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - conditioning chain (DC removal, notch filters, pulse blanker, AGC)
     - not built yet; ``agc_l1_gain``, ``agc_e5a_gain`` and
       ``agc_e5b_gain`` hold their reset value
   * - measurement unit
     - not built yet; ``pps_out`` is held low and ``time_mark`` is
       ignored
   * - split-lobe combination, subcarrier-delay loop, ambiguity
       sequencing, aiding, bit and secondary-code synchronization
     - not built yet
   * - acquisition engine
     - not built yet
   * - measurement, symbol and acquisition host rings
     - registers exist, no producer writes them yet

Failing tests
-------------

None listed.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - scheduler per-channel arrays
     - several 80-entry arrays are read with a 7-bit channel index;
       synthesis warns that an index past the last channel reads an
       undefined value. No such index is reachable through the host, which
       refuses channels past the last, but the netlist and the RTL may
       differ there, which an equivalence check will report

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure and reason
   * - core clock of the full build at the slow corner, 2,444 ps
     - missed by 291 ps in synthesis (``make synth``) on the combiner's
       early-minus-late difference, and by 95 ps on the reset-gated
       ``m_axi_awvalid``. An earlier miss of 139 ps on the lane's job-slot
       select is fixed. Every unit alone and the layout build meet the clock
   * - at full load no chunk lost or late over 10 ms, ring slack above 25%,
       boundary to applied update within 20 us
     - not measured: the full-load run is not built
   * - AltBOC code jitter within 15% of theory; settling on the main peak
       in 98 of 100 trials
     - not measured: the split-lobe combination and subcarrier loop are not
       built

Checks not yet run
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - coverage, formal proofs
     - they join once every unit runs at the top level
   * - layout (``make pnr``), equivalence of the netlists, gate-level
       simulation
     - not set up yet
   * - shadow write during a pending commit from the host port
     - checked in ``host_shadow`` at unit level only, because the pending
       window is too short to hit reliably from the top
