Synchronization unit
--------------------

The synchronization unit (``rb_sync``) is placed on the update path between
the loop unit and the scheduler. It watches every discriminator set that the
loop takes, pairs it with the loop's update for that set, finds the data bit
edges of each channel from the signs of its prompt, moves the lane's epoch
count so that longer integrations start on bit edges, finds the phase of a
pilot's secondary code and moves the lane's secondary index onto it, and
writes the channel's bit-aligned soft symbols and its synchronization events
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
     - search the secondary-code phase of pilots

Other bits of ``SYNC_BIT`` read as zero. The settings are sampled for each
update when the unit takes it.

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
towards the scheduler unchanged, except for an epoch move (below), which
changes only its ``sync_toggle`` and ``epoch_delta``.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

Bit synchronization assumes one primary epoch per integration
(``int_len`` = 1), so each dump is one epoch of the data bit. Per channel the
unit keeps a position ``pos`` in the bit (0 to ``N - 1``), the previous
prompt sign, and a histogram of 32 bins of 5 bits with their total ``T``
(8 bits). The sign of a dump is 1 when ``sym_p`` is negative.

For every paired set of the channel's generation, while the channel is not
locked and ``N`` is at least 2, a set with ``int_len`` other than 1 only drops
the previous sign. Otherwise:

1. If a previous sign exists and differs from this one, ``h[pos]`` rises by
   one, saturating at 31, and ``T`` rises by one, saturating at 255.
2. The bin wins when, after step 1, ``h[pos] >= W`` and ``2 * h[pos] > T``.
   The channel is then locked, this dump is the first of a bit (``pos``
   becomes 1, the bit position of its boundary), and an event record is
   written.
3. Otherwise ``pos`` advances by one, wrapping from ``N - 1`` (and from any
   value of ``N`` or more) to 0, and the sign is stored as the previous sign.

Once locked, the histogram is no longer updated. The unit sums ``sym_p`` and
``sym_dp`` over the dumps of each bit, starting with the dump that won, and
follows the bit position of every boundary. For a paired set of a locked
channel, with ``L = int_len`` (0 taken as 1):

1. ``E = L - delta`` when a move is pending and the set has
   ``sync_applied`` set, else ``E = L``. The boundary's bit position is
   ``p = (pos + E) mod N`` and becomes ``pos``. The move is no longer
   pending after a set with ``sync_applied``.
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
move, being of the old generation, is dropped by the scheduler. The unit
never writes ``sec_delta``.

Secondary-code synchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The search runs on the lobe 0 pilot code (code 0) of a channel whose pilot
carries no data and whose carrier is tracked with a four-quadrant PLL, so
that the wiped prompt is positive once the secondary code is aligned. The
discriminator set carries the code's ``sec_base`` and ``sec_len`` and the
lane's index ``x`` of the integrated epoch (``sec_idx``). The search applies
to a paired set of the channel's generation when ``sec_on`` is 1, the
channel is not yet secondary-locked, ``int_len`` is 1, ``sec_len`` is at
least 2 and ``x < sec_len``. Such a set does not enter bit synchronization.

Per channel the unit keeps a hypothesis ``h`` (11 bits), an agreement count
``A`` and a dump count ``n`` (12 bits each), all 0 after a start. For each
set of the search:

1. ``y = x + h``, less ``sec_len`` when it reaches ``sec_len``. The unit
   reads chip ``c_x`` at bit ``sec_base + x`` and chip ``c_y`` at bit
   ``sec_base + y`` of the channel's secondary memory.
2. The set agrees when ``s xor c_x`` equals ``c_y``, where ``s`` is 1 for a
   negative ``sym_p``. This undoes the lane's wipeoff with the chip at its
   own index and compares with the chip that hypothesis ``h`` predicts.
3. ``A`` rises by one for an agreeing set and ``n`` rises by one.
4. When ``n`` reaches ``sec_len``: if ``A >= sec_len - (sec_len >> 3)`` the
   channel is secondary-locked. The update then leaves with ``sync_toggle``
   inverted and ``sec_delta[0] = h``, and an event record is written.
   Otherwise ``h`` advances by one (to 0 after ``sec_len - 1``) and ``A`` and
   ``n`` restart.

Each hypothesis takes ``sec_len`` dumps, so the search ends within
``sec_len^2`` dumps (625 ms for a 25-chip code at 1 ms). The work per dump is
two word reads and one comparison, whatever the length. Any length up to the
2,048 bits of the memory is handled, but codes of more than about 100 chips
take longer than a second per hypothesis. The code must differ from each of
its other cyclic shifts in more than an eighth of its chips, which holds for
the standard secondary codes, or an early hypothesis can win. The other
secondary indices are not moved. A start clears the search, and the update of
a lock that meets a start is dropped by the scheduler as stale.

The reads go through ``sec_rd``: the unit presents the channel and the word
(bits 10 to 8 of the bit address) and ``rb_code`` takes the read in a cycle
in which no lane, acquisition port or host write uses the secondary memory,
and returns the 256-bit word two cycles later. The bit is selected by bits 7
to 0 of the address. The search therefore adds at least six cycles to the
set's update.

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
bits 10:0, ``A`` in bits 27:16 and ``sec_len`` in bits 43:32. Flags bit 1 is 1
in every record of a bit-locked channel. All other bits are zero. An event
record is always written, whatever ``symbols_on`` says.

Order and timing
~~~~~~~~~~~~~~~~

The unit takes an update from the loop when it holds none, and offers it to
the scheduler four cycles later (later while a secondary-code search waits
for its reads), together with its record if it has one.
It takes the next update only after the scheduler, and the record port when
there is a record, have accepted. The loop answers one set per 20 cycles, so
the unit adds four cycles to each update and never limits the rate.

Reset
~~~~~

A core reset clears every channel's state and drops the update in progress.
No update is taken and no update or record is offered while ``rst_n`` is low.
