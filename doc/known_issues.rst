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
   * - secondary-code synchronization of data codes and of lobe 1
     - ``rb_sync`` searches and moves only the lobe 0 pilot code (code 0);
       the data codes and lobe 1's codes keep their indices, and a pilot
       tracked with a Costas PLL (sign ambiguous) is not supported

Failing tests
-------------

None listed.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - band limit of the model's test signals
     - the signals are sampled from ideal chips with no front-end filter, so
       at four or eight samples a chip the correlation against code delay
       is a staircase and the code discriminator is flat within an eighth
       or a sixteenth of a chip of the peak; the top-level tracking tests
       therefore judge the fine delay, not the code NCO's offset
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
   * - code lock threshold with 1 ms integrations
     - a split channel's C/N0 estimate reads about 41.5 dB-Hz at 45 dB-Hz
       (38.7 dB-Hz at the lowest one dump in a thousand), and on noise
       alone, in code-only mode after a coast timeout, up to 38.6 dB-Hz.
       With a code lock threshold of 37 dB-Hz a channel that timed out can
       settle on noise and time out again (15 timeouts for 12 channels in a
       one-second outage); at 39 dB-Hz each outage gives one timeout, but
       channels at 45 dB-Hz drop into coast now and then. The dump-level
       outage runs use 37 dB-Hz (``make dumplevel-outage``)
   * - static code offset of first-order DLLs
     - the carrier aiding term and the gain terms of the code rate round
       toward minus infinity, about one unit of 2^-32 chip a sample in all,
       so a BPSK(10) channel with a DLL gain of 0.01 a dump tracks 0.002
       chip (0.6 m) behind the signal (``make dumplevel-bpsk``)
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
       estimate (``make synth``) with 1 ps to spare, and by 1 ps with
       150 ps of setup uncertainty added; the engine's own transform,
       sequencer and spectrum side meet it alone with 1 to 2 ps. No
       layout has been made with the engine
   * - acquisition storage
     - the engine holds 21 macros of 256x256 bits and six smaller ones
       (``doc/arch/acq.rst``), more than the rings, scheduler and code
       generator together
   * - core reset with an AXI valid high at the top level
     - the valid outputs fall at the first core clock edge of a core reset
       (``host_reset`` checks it), but no top-level test resets the core
       while a valid is high, so ``tb_top``'s edge check is not exercised
       there
   * - snapshot overrun at the top level
     - a snapshot that falls behind the ring and ends its search with
       ``LOST`` is tested only in the acquisition unit testbench
       (``acq_search_lost``); the top-level runs cannot make the snapshot
       port that slow
   * - aiding during a coast
     - with valid aiding the coasting channel's fine delay still moved
       0.03 chip over a one-second outage against 0.04 chip without,
       because the held filter residual carries the PLL's noise
       (``make dumplevel-outage``)
   * - thin timing margin
     - the full build meets the core clock with 1 ps to spare by the
       synthesis estimate (``make synth``), because synthesis spends spare
       time on area, and by 1 ps with 150 ps of setup uncertainty added, so
       every core-clock path has at least 150 ps; no layout has been run,
       so the margin after placement and routing is unknown

Missed targets
--------------

None listed.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - coverage in CI
     - every unit now runs at the top level, so coverage belongs in CI, but
       it is not there: ``make coverage`` builds the full top-level
       testbench in Verilator with coverage, which took over ten minutes on
       a loaded machine before any test ran, and then runs every test again,
       far past the CI aim. It runs outside CI, and its figure for the
       current design has not been measured
   * - formal proofs beyond the scheduler and the sample FIFO
     - ``make formal`` (in CI) holds two bounded proofs: exclusive channel
       ownership in the scheduler at two lanes and four channels to a depth
       of 28 cycles, and in-order, once-only delivery through the sample
       FIFO to a depth of 48 steps. Record order and accounting in the host
       rings and progress bounds have no proof yet; their concurrent
       assertions run in every simulation
   * - layout (``make pnr``), equivalence of the netlists, gate-level
       simulation
     - not set up yet
