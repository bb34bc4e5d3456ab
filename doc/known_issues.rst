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
   * - secondary-code synchronization
     - not built; ``rb_sync`` has bit synchronization and symbol records
       only, because the discriminator set carries neither the channel's
       secondary-code base and length nor the lane's secondary index, and
       the secondary memory has no read port for it (``rb_sec_rd_if``)
   * - epoch alignment after synchronization
     - ``rb_sync`` leaves the epoch and secondary-index deltas as the loop
       wrote them, so nothing drives the lane's alignment (design-review
       finding R2); a channel that integrates over several epochs cannot
       start its integrations on the bit edge that ``top_track_sync``
       shows being found
   * - symbol host ring
     - registers exist, no producer writes it yet

Failing tests
-------------

None listed.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - host register file past the split size
     - ``rb_host_regs`` holds about 780 lines of logic, most of them one
       access sequencer (decode, global and ring registers, shadow RAM,
       commands, memory windows, unit forwarding), past the 600 lines at
       which a module is split; the global registers and the channel
       command path would go to modules of their own
   * - combiner testbench under the coverage build
     - ``tb_combloop`` reports update mismatches when run through the
       Verilator coverage wrapper, already before the split-lobe
       combination was added; the simulator runs it clean. The combiner's
       lines are covered only through the top-level tests there
   * - combiner area
     - the detector pipeline carries 28 multipliers, three vectoring
       CORDICs and four dividers for every dump, single-lobe or split; the
       side-peak and subcarrier groups could share the code group's
       multipliers at the cost of a longer take interval
   * - code rate limit of E5 sideband channels
     - the lane supports at most one chip per four samples, and the loop
       clamps the code rate there (2^30). A sideband stream carries exactly
       four samples a chip at zero Doppler, so an E5 sideband channel cannot
       follow positive code Doppler
   * - blanked samples in the ring format
     - a blanked sample leaves the requantizer as code 0 (level +1),
       because the ring format has no zero level, so a long run of blanked
       samples carries a small positive bias on I and Q
   * - notch adaptation speed depends on the input level
     - the notch filters use plain LMS without power normalization, so the
       convergence time scales with the square of the input level; the AGC
       holds that level, but ``notch_mu`` is set for the level the AGC
       target gives
   * - acquisition engine timing margin
     - the full build with the engine meets the core clock by the synthesis
       estimate (``make synth`` recipe) with 7 ps to spare, the worst path
       in a lane; the engine's own transform, sequencer and spectrum side
       meet it alone with 1 to 2 ps. No shortest-period run and no layout
       have been made with the engine
   * - acquisition storage
     - the engine holds 21 macros of 256x256 bits and six smaller ones
       (``doc/arch/acq.rst``), more than the rings, scheduler and code
       generator together
   * - acquisition at one chip a snapshot sample
     - CODE_RATE holds less than one chip a sample, so a code period of
       exactly ``L`` snapshot samples cannot be set: with ``R`` at its
       largest value the replica slips one chip after its first sample. The
       tests search with ``M`` above ``L``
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
