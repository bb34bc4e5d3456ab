Synchronization unit microarchitecture
--------------------------------------

``rb_sync`` holds one update at a time. A register keeps the last
discriminator set that the loop took, with the channel, generation, boundary
index and the two symbol values. When the loop offers its next update the
unit takes it, marks it as the answer to that set (or to a start
initialization when no set was taken since the previous update) and reads
the channel's state word.

.. list-table::
   :header-rows: 1

   * - Cycle after the take
     - Work
   * - 0
     - update, paired set and the ``SYNC_BIT`` settings registered, state
       read issued
   * - 1
     - state word registered, generation compared
   * - 2
     - bit position of the boundary, a nine-step restoring remainder
   * - 3
     - histogram bin, total, win test, grid remainder, move decision and
       symbol sums; record beats, the update and the new state word
       registered
   * - 4 on
     - update and record offered; the state is written when both have been
       accepted

The histogram is a 160-bit field of the state word. The step reads and
writes one 5-bit bin selected by the position, so the work per update is
bounded and no bin is ever searched. The state word (284 bits used) lives in
an ``rb_ram_sp`` of 128 words of 320 bits, five 128x64 macros, and a reset
flop per channel marks state written by a start initialization since reset.

The loop answers one set per 20 cycles and the unit needs five cycles per
update when the scheduler and the record port accept at once, so it never
limits the update rate. The scheduler sees each update four cycles later
than it did without the unit. The two remainders (of a 9-bit and a 5-bit
value by at most 32) are small restoring dividers, not divide operators.

The secondary-code search adds four phases between the position stage and
the step: a read of the word that holds the chip at the lane's index, its
answer, and the same for the hypothesis. Its counters take 36 bits of the
state word.
