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

Search engine
~~~~~~~~~~~~~

``rb_sync_search`` holds every channel's window buffers, one request slot
and one result slot per channel, and one scoring pipeline that all channels
share. The update pipeline reaches it only through the window port, the
request and drop pulses, and the result lookup and consume. It never waits
for the engine.

.. list-table::
   :header-rows: 1

   * - Storage
     - Contents
     - Full build (80 channels)
     - Layout build (8 channels)
   * - window buffers
     - 256 sign bits at address ``{channel, buffer}``
     - ``rb_ram_sp`` 256 x 256, one fakeram7_256x256
     - ``rb_ram_sp`` 16 x 256 in flops
   * - request slots
     - generation, buffer, ``x0``, ``sec_base``, ``K``, magnitude, ``W``
       (47 bits)
     - ``rb_ram_sp`` 128 x 64, one fakeram7_128x64
     - flops
   * - result slots
     - generation, ``h*``, best and second score (31 bits)
     - ``rb_ram_sp`` 128 x 64, one fakeram7_128x64
     - flops
   * - request and result flags
     - one each per channel
     - flops
     - flops
   * - code register
     - the channel's 2,048 secondary bits
     - 2,048 flops
     - 2,048 flops

The slot memories are a power of two deep, so a channel number is their
address. The window memory is rounded up in the same way, to a depth that
the wrapper either keeps in flops or tiles with whole macros. The full build
has about 3,400 flops in the engine, most of them the code register and the
two 256-bit registers of the scoring pipeline.

Taking a request
^^^^^^^^^^^^^^^^

A request sets the channel's flag and writes its slot, replacing a slot not
yet taken. A round-robin arbiter picks, one cycle behind the flags, the first
flagged channel above the last one taken, or the first of all when none is
above. The two picks are formed side by side, each as the lowest set bit of
its flag vector. The engine takes the pick when it is idle, its previous
result has been written, the flag is still set, no request writes the slot
memory in that cycle and no drop names the channel. The take
clears the flag, reads the slot and samples both tolerances. A flagged
channel is taken within ``CHANNELS`` searches: a pick formed just before its
flag was set can start one search out of turn, and every other channel is
passed at most once.

The fetch reads the window word in the first cycle in which the pipeline
does not use the window port, and the channel's eight secondary words in
order through ``sec_rd``, each held until the code unit takes it. The words
land in the code register in the order of their answers.

Scoring
^^^^^^^

Scoring starts when the window and all eight words are in. Chip index ``j``
runs from 0 to ``W + K - 2``, one a cycle, with the pointer
``p = (x0 + j) mod K`` kept by an increment and a compare with ``K - 1``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - ``j`` and ``p``, tagged when ``j >= W - 1`` (a hypothesis is
       complete), ``j = W - 1`` (hypothesis 0) and ``j = W + K - 2`` (the
       last)
   * - address
     - bit address ``sec_base + p``, 11 bits, wrapping as the lane's
       secondary address does
   * - select 1
     - 64 bits, each a 32-way choice by address bits 4:0
   * - select 2
     - the chip, a 64-way choice by address bits 10:5
   * - shift
     - the predicted register: the chip enters at bit ``W - 1`` and every
       other bit moves down one, so after chip ``W - 1 + h`` bit ``i`` holds
       ``c(x0 + i + h)``
   * - count 1
     - mismatches ``e`` against the received signs, agreements (``not e_i`` signed,
       ``not (e_i xor e_(i-1))`` on magnitude), masked to bits below ``W``
       and above 0 on magnitude, and 16 counts of 16 bits
   * - count 2
     - four sums of four counts
   * - count 3
     - the score
   * - track
     - best score, ``h*`` and second score
   * - decide
     - lock when the best score is at least ``T`` and the second is below
       it

The window register holds the signs ``s`` until hypothesis 0, whose
predicted bits are the chips that the lane wiped, so the mismatches of
hypothesis 0 are the signs themselves. In that cycle the register takes
``s xor c(x0 + i)``, the received signs ``r``, and later hypotheses compare
``r`` with the predicted register, giving the mismatches ``e``. The
magnitude rule ``r_i xor r_(i-1) = c_i xor c_(i-1)`` holds exactly when
``e_i = e_(i-1)``, so it needs one more exclusive or of ``e`` with itself
shifted by one bit.
Insertion at bit ``W - 1`` needs a choice only at the top bit of each
16-bit group, because ``W`` is a multiple of 16. The tracker replaces the
best score only with a larger one, so ``h*`` is the smallest hypothesis that
reaches it, and a later tie lifts the second score to the best. The product
``W * tol`` is registered in the cycle after the start and ``T`` one cycle
later, long before the first decision.

Timing
^^^^^^

A search needs one cycle to take the request, one to read the slot and
eight to present the secondary reads, whose answers come two cycles after
each is taken. The decision follows the last secondary word by
``W + K + 9`` cycles and the result flag by ``W + K + 11``, so a search
takes about ``W + K + 22`` cycles when the code unit and the window port are
free. At ``W`` = 256 and ``K`` = 2,048 the unit testbench measured 2,329
cycles a search and 186,347 cycles (455 us) to drain all 80 channels
queued at once.

Drops and results
^^^^^^^^^^^^^^^^^

A drop clears the channel's flag and result. A search of the channel that
is still fetching completes its reads, so the read handshake stays whole,
and then ends without scoring. A search that is scoring is flushed in the
cycle of the drop, and one dropped in the cycle that starts the scoring is
flushed in the next. A decision in the cycle of the drop, or a result write
still waiting when the drop arrives, writes nothing.

The result slot has one port. A lookup takes it, so a locked decision
waits in a one-entry write register for a cycle without a lookup and the
next take waits for the write. The write sets the channel's flag, and wins
over a consume of the same channel in the same cycle. ``result_valid``
gives the channel's flag after the drop and consume of the lookup cycle.
A reset clears every flag and the engine, and leaves the memories as they
are.
