Synchronization unit
--------------------

The synchronization unit (``rb_sync``) is placed on the update path between
the loop unit and the scheduler. It watches every discriminator set that the
loop takes, pairs it with the loop's update for that set, finds the data bit
edges of each channel from the signs of its prompt, moves the lane's epoch
count so that longer integrations start on bit edges, finds the secondary
phase of the channel's code 0 and moves the lane's secondary index onto it,
and writes the channel's bit-aligned soft symbols and its synchronization events
as symbol records. Updates pass through it in order, one for one.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - core clock and its synchronous reset
   * - ``disc``
     - in
     - the combiner-to-loop link, watched only (``rb_disc_if``, modport
       ``monitor``)
   * - ``loop_update``
     - in
     - NCO updates from the loop (``rb_nco_update_if``)
   * - ``update``
     - out
     - NCO updates to the scheduler (``rb_nco_update_if``)
   * - ``record``
     - out
     - symbol records to the host DMA (``rb_record_if``), ring ``RING_SYM``
   * - ``sec_rd``
     - out
     - word reads of the secondary memory in ``rb_code``
       (``rb_sec_rd_if``)
   * - ``bit_epochs``, ``bit_win``, ``symbols_on``, ``sec_on``
     - in
     - settings from the combiner register ``SYNC_BIT``

Registers
~~~~~~~~~

The settings lie in the combiner's register range.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``0x04004``
     - 5:0
     - ``bit_epochs``
     - 0
     - dumps per data bit ``N``; bit synchronization is off below 2, and
       values above 32 are taken as 32
   * - ``0x04004``
     - 12:8
     - ``bit_win``
     - 8
     - sign changes ``W`` that a bin needs to win, 1 to 31 (0 is taken as 1)
   * - ``0x04004``
     - 16
     - ``symbols_on``
     - 0
     - write symbol records
   * - ``0x04004``
     - 17
     - ``sec_on``
     - 0
     - search the secondary-code phase of code 0 of every channel

Other bits of ``SYNC_BIT`` read as zero. The settings are sampled for each
update when the unit takes it.

Two fields of each secondary-code register of the channel configuration
(CFG4 to CFG7, code ``j`` in CFG4 + ``j``) set the relation of a code to
code 0. The lane applies them as described under codes that follow.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - CFG5 to CFG7
     - 15:11
     - ``sec[j].offset``
     - epochs by which code ``j``'s secondary index leads code 0's, 0 to 31,
       taken modulo ``sec[j].len``
   * - CFG5 to CFG7
     - 31
     - ``sec[j].follow``
     - code ``j`` takes its secondary index from code 0 at every move

The same bits of CFG4 have no effect.

Pairing
~~~~~~~

The loop takes one request at a time and answers it before it takes the
next, so the unit pairs updates with requests as follows. A discriminator set
is taken when ``disc.valid`` and ``disc.ready`` are both high. An update from
the loop answers the set taken since the previous update, if there is one,
and otherwise a start initialization. An update that answers a start
initialization clears the channel's state and stores the update's generation.
A set whose generation differs from the stored one, or of a channel that has
had no start initialization since reset, changes nothing. Every update leaves
towards the scheduler unchanged, except for a move (below), which changes
only its ``sync_toggle``, ``epoch_delta`` and ``sec_delta``.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

Bit synchronization assumes one primary epoch per integration
(``int_len`` = 1), so each dump is one epoch of the data bit. Per channel the
unit keeps a position ``pos`` in the bit (0 to ``N - 1``), the previous
prompt sign, and a histogram of 32 bins of 5 bits with their total ``T``
(8 bits). The sign of a dump is 1 when ``sym_p`` is negative.

For every paired set of the channel's generation, while the channel is not
locked and ``N`` is at least 2, a set with ``int_len`` other than 1 only drops
the previous sign. Otherwise the steps below use ``pos``, or 0 when ``pos`` is
``N`` or more (after ``N`` was lowered):

1. If a previous sign exists and differs from this one, ``h[pos]`` rises by
   one, saturating at 31, and ``T`` rises by one, saturating at 255.
2. The bin wins when, after step 1, ``h[pos] >= W`` and ``2 * h[pos] > T``.
   The channel is then locked, this dump is the first of a bit (``pos``
   becomes 1, the bit position of its boundary), and an event record is
   written.
3. Otherwise ``pos`` advances by one, wrapping from ``N - 1`` to 0, and the
   sign is stored as the previous sign.

Once locked, the histogram is no longer updated. The unit sums ``sym_p`` and
``sym_dp`` over the dumps of each bit, starting with the dump that won, and
follows the bit position of every boundary. For a paired set of a locked
channel, with ``L = int_len`` (0 taken as 1):

1. ``E = L - delta`` when a move is pending and the set has
   ``sync_applied`` set, else ``E = L``. The boundary's bit position is
   ``p = (pos + E) mod N`` and becomes ``pos``. A set with
   ``sync_applied`` ends the pending move (see moves and their deltas).
2. The sums take the set's ``sym_p`` and ``sym_dp``.
3. If ``p`` = 0 the boundary is a bit edge. A symbol record with the sums is
   written when ``symbols_on`` is 1 (and only then does ``seq`` advance), and
   the sums restart.
4. Otherwise, if ``L`` is greater than 1, no move is pending and
   ``r = p mod min(L, N)`` is not 0, the unit moves the epoch count: the
   update leaves with ``sync_toggle`` inverted and ``epoch_delta = r``, the
   move is pending with ``delta = r``, and the sums restart.

The lane applies the move at the start of the chunk after the boundary, when
its epoch count is 0 (a chunk is shorter than any epoch), so the next
boundary comes ``L - r`` epochs later and lies on the grid of ``min(L, N)``
epochs that starts at a bit edge. Every later boundary stays on that grid
when ``N`` is a multiple of ``L`` or ``L`` a multiple of ``N``, which is the
configuration the unit supports. Software lengthens a locked channel's
integrations by a commit of ``int_len``. A start initialization clears a
pending move with the rest of the state, and the update that carried the
move, being of the old generation, is dropped by the scheduler.

Secondary-code synchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every code of a channel that carries a secondary code is brought onto the
signal's secondary phase. The unit searches one code, code 0 (the code on the
lobe 0 pilot taps), and moves the lane's index of that code. Every other code
whose configuration has ``follow`` set takes its index from code 0 in the
lane, by the epoch relation of the signal, with no search of its own. Code 0
is the pilot where the channel has one, and the data code of a data-only
channel.

.. list-table::
   :header-rows: 1

   * - Signal and mode
     - Searched code (code 0)
     - Search
     - Codes that follow, offset 0
   * - Galileo E5, full-band AltBOC
     - E5a-Q
     - signed
     - E5a-I (1), E5b-Q (2), E5b-I (3)
   * - Galileo E5, sideband streams
     - E5a-Q on E5L
     - signed
     - E5a-I (1), E5b-Q on E5U (2), E5b-I on E5U (3)
   * - Galileo E1
     - E1-C
     - signed
     - none, E1-B has no secondary code
   * - GPS L5
     - Q5
     - signed
     - I5 (1)
   * - BeiDou B2a
     - B2a pilot
     - signed
     - B2a data (1)
   * - any of the above with the pilot tracked by a Costas PLL
     - the pilot
     - magnitude
     - as above
   * - data-only channel (GPS L5 I5, BeiDou B1I)
     - the data code
     - magnitude
     - none

The search works on ``sym_p0``, lobe 0's own term of the prompt, which
equals ``sym_p`` for a single-lobe channel. The coherent prompt of a split
channel would not do, because before the lock lobe 1's pilot is wiped off
its phase with a code of its own (E5b-Q beside E5a-Q), and the two lobes
cancel on about half of the epochs.

The search is signed when the channel's ``pll_type`` is ``PLL_FOUR_QUAD``,
since the pilot's wiped prompt is then positive once its secondary code is
aligned. It works on the correlation magnitude when ``pll_type`` is
``PLL_COSTAS``, because the prompt's sign is then either ambiguous by half a
carrier cycle or carries the data bit. The sign is left to the PLL or the bit
decision. A data-only channel must be tracked with a Costas PLL.

Search of code 0
^^^^^^^^^^^^^^^^

The discriminator set carries code 0's ``sec_base`` and ``sec_len`` (``K``)
and the lane's index ``x`` of the integrated epoch (``sec_idx``). The search
applies to a paired set of the channel's generation when ``sec_on`` is 1, the
channel is not yet secondary-locked, no move is pending (see below),
``int_len`` is 1, ``K`` is at least 2 and ``x < K``. Such a set does not enter
bit synchronization.

Per channel the unit keeps a hypothesis ``h`` (11 bits), a dump count ``n``,
a window score ``A``, and a segment's agreement count ``a`` and dump count
``m`` (12 bits each), all 0 after a start. For each set of the search:

1. ``y = x + h``, less ``K`` when it reaches ``K``. The unit reads chip
   ``c_x`` at bit ``sec_base + x`` and chip ``c_y`` at bit ``sec_base + y``
   of the channel's secondary memory.
2. The set agrees when ``s xor c_x`` equals ``c_y``, where ``s`` is 1 for a
   negative ``sym_p0``. This undoes the lane's wipeoff with the chip at its
   own index and compares with the chip that hypothesis ``h`` predicts.
3. When ``y`` is 0 and ``m`` is not 0, the segment closes. ``A`` rises by
   ``f(a, m)``, and ``a`` and ``m`` restart from 0.
4. ``a`` rises by one for an agreeing set, and ``m`` and ``n`` rise by one.
5. When ``n`` reaches ``K`` the window closes with the score
   ``S = A + f(a, m)``. If ``S >= K - t`` the channel is
   secondary-locked, the update leaves with ``sync_toggle`` inverted and
   ``sec_delta[0] = h``, a move is pending with ``delta = 0``, and an event
   record is written. Otherwise ``h`` advances by one (to 0 after ``K - 1``),
   and ``n``, ``A``, ``a`` and ``m`` restart from 0.

``f(a, m)`` is ``a`` for a signed search and the larger of ``a`` and
``m - a`` for a search on magnitude. The tolerance ``t`` is ``K >> 3`` for a
signed search and ``K >> 4`` on magnitude. A segment holds the sets of one
predicted code period, and on magnitude each segment counts with the sign
that fits it best. The data bit of the standard data-only signals spans
exactly one secondary period, so under the right hypothesis no segment holds
a bit edge, and a noise-free window scores ``K`` whatever the bits are. For a
signed search the score is the plain agreement count of the window.

Each hypothesis takes ``K`` dumps, so the search ends within ``K^2`` dumps
(625 ms for a 25-chip code at 1 ms, 10 s for the 100-chip E5 pilots). The work
per dump is two word reads and one comparison, whatever the length. Any
length up to the 2,048 bits of the memory is handled, but codes of more than
about 100 chips take longer than a second per hypothesis, so the 1,800-chip
pilots of GPS L1C and BeiDou B1C are better started at their index from the
receiver time. A wrong hypothesis must score less than ``K - t``, or it can
win before the right one. For a signed search this means that the code
differs from each of its other cyclic shifts in more than ``t`` chips, which
holds for the standard secondary codes. On magnitude every split of the
window into two segments counts (a window of consecutive epochs has at most
two), each segment taken with its better sign, because a data bit can change
at the true period start. The smaller tolerance keeps the 10, 20 and 25-chip
standard codes clear of that (their worst wrong scores are 9, 15 and 20). A
code of 5 chips or fewer cannot be searched on magnitude at all, so such a
code (E5b-I, B2a data) is synchronized by following code 0.

Codes that follow
^^^^^^^^^^^^^^^^^

A move of code 0 is applied by the lane at the start of the chunk after the
update, as every epoch and secondary move is. At the same chunk start, every
code ``j`` of 1 to 3 with ``sec[j].follow`` = 1 and ``sec[j].len`` not 0
takes

``sec_idx[j] = (sec_idx[0] + sec[j].offset) mod sec[j].len``

from code 0's index after its move, and its own ``sec_delta[j]`` is ignored.
The relation is applied at every move of the channel, an epoch move
included, so a following code is put on code 0's phase whatever index it was
started with. Between moves every index advances by one per epoch, so the
relation holds at every later epoch when ``sec[j].len`` divides
``sec[0].len``, as it does for every standard signal. ``follow`` and
``offset`` of code 0 are ignored.

Moves and their deltas
^^^^^^^^^^^^^^^^^^^^^^

A move, of the epoch count or of code 0's secondary index, is pending from
the update that carries it until the first set of the channel's generation
with ``sync_applied`` set. That set ends the pending move before anything
else is decided for it. While a move is pending the unit makes no other move
and no search takes place, because a second inversion of ``sync_toggle``
before the lane applies the first would cancel both.

An update that carries a move has every other delta at zero: ``sec_delta`` of
every code for an epoch move, and ``epoch_delta`` and ``sec_delta[1]`` to
``sec_delta[3]`` for a secondary lock. The loop passes the previous dump's
deltas on unchanged, so without this an epoch move after a secondary lock
would repeat the secondary move, and the other way round. An update that
carries no move leaves every delta as the loop sent it.

Secondary memory reads
^^^^^^^^^^^^^^^^^^^^^^

The reads go through ``sec_rd``. The unit presents the channel and the word
(bits 10 to 8 of the bit address), and ``rb_code`` takes the read in a cycle
in which no lane, acquisition port or host write uses the secondary memory
and returns the 256-bit word two cycles later. The bit is selected by bits 7
to 0 of the address. The read at ``x`` is presented first, and the read at
``y`` from the cycle after it is taken.

Where requests meet
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a window would close with a lock while an epoch move is pending
     - cannot happen, because no search takes place while a move is pending
   * - an epoch move falls due while the secondary move is pending
     - no move is made, and the bit position follows as for a set without
       a move
   * - a set with ``sync_applied`` that meets the other search conditions
     - the pending move ends first, so the set is searched
   * - a start initialization while a search is under way
     - the search state is cleared with the rest, sets of the old generation
       change nothing, and the update of a lock that meets the start is
       dropped by the scheduler as stale
   * - ``sec_on`` cleared during a search
     - sets go to bit synchronization and the search state is kept, so the
       window resumes when ``sec_on`` is set again
   * - a set with ``int_len`` other than 1 during a search
     - it is neither searched nor counted, and goes to bit synchronization
   * - a host write to the secondary memory of a channel being searched
     - the read sees the old or the new bit and the outcome of the search is
       not specified, so the memory of a running channel must not be written
   * - the secondary memory is busy when a read is presented
     - the unit waits, and the loop's next update waits behind it

Symbol records
~~~~~~~~~~~~~~

A symbol record is two beats on ring ``RING_SYM``. The header carries
``rec_type`` 3, ``length_beats`` 2, the channel, the generation and the
channel's ``seq``, which counts the channel's symbol records of both kinds
from 0 after each start initialization.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Symbol record (flags bit 0 = 0)
     - Event record (flags bit 0 = 1)
   * - 0
     - 63:0
     - header
     - header
   * - 0
     - 105:64
     - stream sample index of the last dump's boundary, ``chunk * 1024 +
       offset``
     - the same, of the winning dump
   * - 1
     - 23:0
     - pilot soft symbol, the sum of ``sym_p``
     - ``pos`` of the winning bin (bits 4:0)
   * - 1
     - 47:24
     - data soft symbol, the sum of ``sym_dp``
     - ``h[pos]`` (bits 28:24)
   * - 1
     - 55:48
     - ``N``
     - ``T``

A secondary-lock event has flags bits 0 and 2 set and carries ``h`` in beat 1
bits 10:0, the window's score ``S`` in bits 27:16 and ``sec_len`` in bits
43:32. Flags bit 1 is 1
in every record of a bit-locked channel. All other bits are zero. An event
record is always written, whatever ``symbols_on`` says.

Order and timing
~~~~~~~~~~~~~~~~

The unit takes an update from the loop when it holds none, and offers it to
the scheduler together with its record, if it has one. It takes the next
update only after the scheduler, and the record port when there is a record,
have accepted. When both accept at once, the cycles are as follows.

.. list-table::
   :header-rows: 1

   * - Update
     - Offered after the take
     - Cycles per update
   * - without a search
     - 4
     - 5
   * - with a search, both reads taken when presented
     - 8
     - 9

Each cycle in which the secondary memory is busy with a presented read adds
one cycle to both figures. The loop answers one set per 20 cycles, so the
unit never limits the rate while its reads wait no more than 11 cycles.

Reset
~~~~~

A core reset clears every channel's state and drops the update in progress.
No update is taken and no update or record is offered while ``rst_n`` is low.
