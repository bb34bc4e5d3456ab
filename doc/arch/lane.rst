Lane microarchitecture
----------------------

The lane is built from a control block (``rb_lane``), a set-up sequencer
(``rb_lane_setup``), the correlator datapath (``rb_lane_dp``) and the
output former (``rb_lane_finish``). It holds no RAM. Every storage element
is a flop, the largest being the two job places, the two chip windows and
the ring word buffer.

Job places and set-up
~~~~~~~~~~~~~~~~~~~~~

A transferred job is copied whole into one of two job places, used
alternately, and its place is freed when its writeback is taken. The set-up sequencer then spends 20 cycles on it with one
16 x 16 multiplier and a few 32-bit adders, one product or one add per
register and cycle. It forms the lobe phase and lobe rate from
``lobe_ratio`` times the code phase and code rate (five partial products),
the offset phase of each lobe stream from the chunk number times the IF rate
(five partial products per stream), the wipeoff phase and rate of each pass,
three times the code and phase rates, the state after the chunk, the
alignment of the epoch and secondary indices, the integration boundary, the
chip window start and the LFSR capture index. The wipeoff phase of a pass is
one accumulator, because carrier, lobe and offset phases are all linear in
the sample number modulo 2^32.

The secondary index of a code that follows code 0 is the remainder of code
0's aligned index plus the code's offset by the code's length. One restoring
step is taken per set-up cycle (steps 4 to 15), and the indices after the
chunk are formed from the result in steps 17 and 18, so the set-up still
takes 20 cycles.

Pass pipeline
~~~~~~~~~~~~~

Three pointers walk the same pass order: the chip request pointer, the ring
request pointer and the datapath pointer. Each owes a pass only once its
job's set-up is done. The chip request pointer also writes the pass's
constants into the bank of its chip window, so two passes can be in flight
in the datapath with different constants. A bank is freed when the pass's
result is taken.

A pass starts on the first beat of its window rather than on the last. Group
``g`` can read no chip past window chip ``g + 5`` (``GROUP_CHIP_REACH``): the
window starts two chips before the prompt, the largest tap offset is two
chips, and at the highest code rate of 2^30 + 2^16 a group moves the phase
by at most one chip, so one chip covers the rounding. The issue condition
therefore compares the beat count of the window with ``(g + 5) / 32``. Only a
window that is not complete can hold back a group, and that is always the
window being delivered, so the single beat counter serves both banks. A beat
carries 32 groups, and the code generator delivers the beats of a lane
window at most 16 cycles apart, so after its first group a pass is held back
only by its ring words.

The datapath takes one four-sample group a cycle.

=====  =======================================================================
Stage  Work
=====  =======================================================================
1      group phase accumulators: wipeoff phase, code phase low word with its
       carry, code phase high part (the carry is added one group late)
2      per-sample wipeoff phase and code phase, one 32-bit add each
3      table lookup of the wipeoff phase, chip position and fraction of the
       five pilot taps (10-bit adds on the biased tap offsets)
4      chip selection from the 288-chip window, subcarrier parity, epoch
       compares, the four 5 x 6 wipeoff products
5      replica sign, secondary chip per tap epoch, wiped sample, boundary
       flag, first wrapped sample of the group
6      replica sign applied
7      group sums before and from the boundary, per tap and component
8      22-bit chunk sums
=====  =======================================================================

Chip positions are counted in the window, from chip ``idx - 2``, with tap
offsets biased by two chips so that every position is non-negative. The
prompt's epoch wrap and each tap's epoch then follow from comparing the
position with two per-job limits, and no phase is ever reduced modulo the
code length inside the datapath.

The boundary splits each group's products into a sum before and a sum from
the boundary sample, so a boundary inside a group closes the old sums and
opens the new ones in the same cycle. When a pass result cannot be taken,
because the previous job's outputs are still waiting, the whole datapath
holds.

Start-up
~~~~~~~~

A job taken by an idle lane spends 24 cycles in set-up before its chip
request and its first ring requests are issued. Its first group follows one
cycle after the first beat of its window, and the rest of the window
arrives while the first pass runs. The chip request of the second pass of a
split job is issued as soon as the first window is complete, so its window
is in place long before the first pass ends. The span from the transfer to
the last ring word of a two-pass job is then the set-up, the latency of the
first beat and two passes, less the ring words the lane holds ahead of the
datapath. The verification document gives the spans measured against the
544-cycle worst-case job of the dispatch margin. A job queued behind another
overlaps its set-up and chip request with the job ahead, and its first group
follows the last group of that job.

Outputs
~~~~~~~

When a job's last pass ends, its job, set-up and LFSR words are copied out
of their slot, so the slot select does not sit in front of the adds. The
output former then adds the chunk sums of both lobes to the context sums in
one cycle (24 saturating 33-bit adds) and forms the writeback and the dump,
which are registered until their handshakes complete.

Budgets
~~~~~~~

=====================================  ======================================
Item                                   Figure
=====================================  ======================================
cycles per pass                        256
idle cycles between passes, measured   0 to 1 with a ring answering in 24
                                       cycles and the code generator in 150
transfer to chip request               24 cycles
first beat of a window to first group  1 cycle
last group to writeback                10 cycles
ring words in flight or buffered       at most 4
chip windows buffered                  2 of 288 chips per code
multipliers                            1 of 16 x 16 (set-up), 16 of 5 x 6,
                                       20 of 8 x 4 bits (subcarrier parity)
=====================================  ======================================
