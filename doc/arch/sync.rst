Synchronization unit microarchitecture
--------------------------------------

``rb_sync`` holds one update at a time. A register keeps the last
discriminator set that the loop took, with the channel, generation, boundary
index, the two symbol values, lobe 0's prompt term, code 0's secondary code
and whether the channel's PLL is a Costas loop. When the loop offers its next
update the unit takes it, marks it as the answer to that set (or to a start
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
     - bit position of the boundary (a nine-step restoring remainder),
       search decision, hypothesis index, closed segment score, lock
       threshold and the two secondary bit addresses
   * - 3, 4
     - search only: the read at the lane's index, then the read at the
       hypothesis, each held until the code unit takes it
   * - 5, 6
     - search only: the two answers, in order, each chip selected from its
       256-bit word
   * - 3 (7 with a search)
     - histogram bin, total, win test, grid remainder, move decision, symbol
       sums and the window score; record beats, the update and the new state
       word registered
   * - 4 (8 with a search) on
     - update and record offered; the state is written when both have been
       accepted

The histogram is a 160-bit field of the state word. The step reads and
writes one 5-bit bin selected by the position, so the work per update is
bounded and no bin is ever searched. The state word (308 bits used) lives in
an ``rb_ram_sp`` of 128 words of 320 bits, five 128x64 macros, and a reset
flop per channel marks state written by a start initialization since reset.

The search keeps five counters in the state word: the hypothesis, the
window's dump count, the score of its closed segments and the current
segment's agreements and dumps. A segment closes on a set whose predicted
index is 0. The closed score is formed in the position stage from the stored
counters, so the step adds only this set's agreement and the fold of the
open segment (a subtraction, a compare and a select on 12 bits) to the score
before the compare with the threshold. The two reads are presented in
consecutive cycles and the answers come back in the same order, so a flag
set by the first answer tells the two apart.

The unit needs five cycles per update without a search and nine with one
when the scheduler, the record port and the secondary memory accept at
once. The loop answers one set per 20 cycles, so the unit never limits the
update rate. The two remainders (of a 9-bit and a 5-bit value by at most 32)
are small restoring dividers, not divide operators.

A move's update has every delta other than its own cleared in the step, so
the deltas that the loop repeats from the previous dump are never applied a
second time. The codes that follow code 0 are set by the lane, which holds
their indices and lengths, so the unit never needs them.
