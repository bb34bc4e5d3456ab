Rebec-GNSS microarchitecture
============================

The block is a time-multiplexed correlator. Channels own no hardware. A
channel is a context record in RAM, and the scheduler hands one channel's
context with one 1,024-sample chunk at a time to one of the identical lanes.
The lane correlates the chunk out of the band's ring buffer and writes the
updated context back. When an integration boundary falls inside the chunk
it also emits a dump, which the combiner turns into discriminators and a
dump record, and the loop unit turns into new NCO words for the channel's
next chunk.

::

   l1_* ---+                                      +--> rb_comb --> rb_loop --+
   e5_* ---+--> rb_intake ==FIFO==> rb_ring --> rb_lane xN <-- rb_code      |
               (fe_clk)            |   ^            ^                        |
                                   |   +------------+----- rb_sched <--------+
                                   +--> snapshot port     (contexts)  NCO updates
   AXI4-Lite <--> rb_host --> AXI4 DMA (records), irq

Clock domains
-------------

Only the sample ports, the packers and the front-end half of each crossing
run on ``fe_clk``. Everything else runs on ``core_clk``. Samples cross in one
asynchronous FIFO per band as groups of eight, each stamped with the tick of
its first sample. Front-end configuration crosses by a handshake and is sent
again after either reset. Each reset pin passes through a reset synchronizer
and is used as a synchronous reset.

Throughput
----------

A lane processes four samples a cycle, so a pass over a chunk takes 256
cycles. A split-lobe channel needs two passes per chunk. The worst-case
demand of the full build is 96 L1 passes per 10,240 cycles and 64 E5 passes
per 5,120 cycles, 5.6 lanes of work, which eight lanes carry at 74% occupancy
when a pass has at most 16 idle cycles. The scheduler therefore queues each
lane's next job while the current one runs.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Budget
   * - ring reads
     - L1 0.30 and E5 0.40 words a cycle against two a cycle per ring
   * - deadline after a chunk's first sample
     - 122,880 cycles for L1, 61,440 for E5 and each sideband
   * - dispatch deadline
     - the deadline less 544 cycles, two passes of 272
   * - dumps
     - at most one per job; combiner and loop take one per 32 cycles
   * - boundary to written update
     - at most 8,184 cycles (20 us)

Storage
-------

.. list-table::
   :header-rows: 1

   * - Unit
     - Storage in the full build
   * - rb_ring
     - four 256x256 macros, two per band interleaved by word
   * - rb_sched
     - three 256x256 macros laid out by owner, the loop-owned RAM
   * - rb_code
     - sixteen 256x256 code RAM banks, secondary memory macros
   * - rb_loop
     - loop state in two 64x256 macros, aiding rates in one 256x32 macro
   * - rb_host
     - the shadow configuration RAM, record FIFOs

Every RAM sits behind ``rb_ram_sp``, which maps arrays over 4,096 bits to the
ASAP7 fakeram macros and keeps smaller ones in flops. The macros have no
write mask, so no two owners ever share a RAM word.

Timing rule
-----------

At the ASAP7 slow corner a core cycle is 2.444 ns, a 32-bit add takes about
1.1 ns and a 16x16 multiply 1.5 ns. A pipeline stage holds at most one of
either, and wider products are split over stages.

.. include:: arch/lib.rst
.. include:: arch/intake.rst
.. include:: arch/ring.rst
.. include:: arch/sched.rst
.. include:: arch/lane.rst
.. include:: arch/code.rst
.. include:: arch/comb.rst
.. include:: arch/loop.rst
.. include:: arch/sync.rst
.. include:: arch/dec.rst
.. include:: arch/dec_front.rst
.. include:: arch/dec_job.rst
.. include:: arch/dec_vit.rst
.. include:: arch/dec_ldpc.rst
.. include:: arch/dec_gf.rst
.. include:: arch/acq.rst
.. include:: arch/meas.rst
.. include:: arch/host.rst
