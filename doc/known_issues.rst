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
   * - conditioning chain, top-level figures
     - the chain is built and checked in its unit tests; the suppression
       in dB and the C/N0 held with interference are not yet measured at
       top level
   * - measurement unit
     - not built yet; ``pps_out`` is held low and ``time_mark`` is
       ignored
   * - split-lobe combination, bit and secondary-code synchronization
     - not built yet
   * - measurement and symbol host rings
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
   * - array reads past the end in unreachable states
     - synthesis warns that some array reads in ``rb_ring_arb``,
       ``rb_ram_sp``, ``rb_code_port`` and ``rb_lane_dp`` can pass the
       array's end, where simulation gives an unknown value and the
       netlist any value. No such index is reachable in operation, but an
       equivalence check will report the difference
   * - loop reference model behind the specification
     - the model of the loop unit does not yet have the trusted-estimate
       form of the side-peak check or the PLL grace count, so the loop unit
       tests take expected values from the closed update written into their
       own case generator
   * - acquisition engine timing only by parts
     - the transform, sequencer, spectrum side and peak list meet the core
       clock when synthesized alone, with 1 to 2 ps to spare on the first
       three by the estimate; ``make synth`` of the full build has not been
       run since the engine landed, so its timing and area there are unknown
   * - acquisition storage
     - the engine holds 21 macros of 256x256 bits and six smaller ones
       (``doc/arch/acq.rst``), more than the rings, scheduler and code
       generator together
   * - acquisition cases not yet run
     - LFSR codes (the window chaining through the captured register
       states), a snapshot that falls behind the ring, a stream restart
       during the snapshot, and a core reset in mid-search are specified but
       covered by no acquisition unit test; the unit chip port model
       returns zero LFSR states
   * - thin timing margin
     - the full build meets the core clock with 34 ps to spare by the
       synthesis estimate (``make synth``); no layout has been run, so
       the margin after placement and routing is unknown

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure and reason
   * - at full load no chunk lost or late over 10 ms, ring slack above 25%,
       boundary to applied update within 20 us
     - met without an acquisition search beside the tracking load
       (``make fullload``), which the requirement includes; the search
       joins the run once the acquisition engine is at the top level
   * - AltBOC code jitter within 15% of theory; settling on the main peak
       in 98 of 100 trials
     - not measured: the split-lobe combination is not built. The loop's
       own closed-loop trials (``loop_trials_sidepeak``, 24 AltBOC starts
       within half a chip with textbook discriminators in place of the
       split correlator statistics) end every trial on the main peak, which
       is no measure of the target

Checks not yet run
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - coverage and formal proofs in CI
     - they join CI once every unit runs at the top level. ``make coverage``
       runs every test in a Verilator build and reports line and branch
       coverage of the RTL alone; no formal proof is written yet
   * - layout (``make pnr``), equivalence of the netlists, gate-level
       simulation
     - not set up yet
