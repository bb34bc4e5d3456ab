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

Missed targets
--------------

None listed.
