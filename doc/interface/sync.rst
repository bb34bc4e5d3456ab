Synchronization unit
--------------------

The synchronization unit (``rb_sync``) is placed on the update path between
the loop unit and the scheduler. It watches every discriminator set that the
loop takes and pairs it with the loop's update for that set. For each channel
it finds the data symbol edges, either from the signs of the prompt (bit
synchronization by histogram) or from the secondary phase of the channel's
code 0, moves the lane's epoch count so that integrations start on symbol
edges, and forms soft symbols of one stream, or of two for a split channel
whose lobes carry separate messages. Code 0's secondary phase is found by a
search engine shared by all channels, which scores every hypothesis against a
stored window of prompt signs. Symbols leave as symbol records to the host
and on the symbol link to the decoder. Updates pass through the unit in order,
one for one.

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
     - symbol and event records to the host DMA (``rb_record_if``), ring
       ``RING_SYM``
   * - ``sec_rd``
     - out
     - word reads of the secondary memory in ``rb_code``
       (``rb_sec_rd_if``)
   * - ``symbols``
     - out
     - the symbol link (``rb_sym_if``, modport ``source``)
   * - ``tol_signed``, ``tol_magnitude``
     - in
     - search tolerances from the combiner register ``SYNC_SEARCH``

The parameter ``CHANNELS`` is the number of channels of the build (80 in the
full build, 8 in the layout build).

Settings
~~~~~~~~

Every synchronization setting belongs to the channel. The fields lie in the
channel configuration, take effect through a commit at a chunk boundary, and
reach the unit with each discriminator set.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - CFG3
     - 15:14
     - ``sym.mode``
     - symbol timing: 0 off, 1 by histogram (``SYM_HISTOGRAM``), 2 from code
       0's secondary phase (``SYM_SECONDARY``); 3 is refused at commit
   * - CFG3
     - 20:16
     - ``sym.len0``
     - symbol length ``N0`` of stream 0 in primary epochs, 1 to 31, 0 for 32
   * - CFG3
     - 21
     - ``sym.lobes``
     - the lobes of a split channel carry separate messages, so stream 1
       exists
   * - CFG3
     - 22
     - ``sym.out``
     - write symbol records
   * - CFG3
     - 23
     - ``sym.sec_search``
     - search the secondary phase of code 0
   * - CFG3
     - 28:24
     - ``sym.len1``
     - symbol length ``N1`` of stream 1, coded as ``len0``
   * - CFG1
     - 15:12
     - ``bit_win``
     - sign changes ``Wb`` that a histogram bin needs to win, 1 to 15 (0 is
       taken as 1)
   * - CFG1
     - 31:28
     - ``sec_win``
     - search window ``W = 16 * sec_win`` dumps, 0 for 256

A stream is a channel and a lobe. Stream 0 exists for every channel. Stream 1
exists when ``split`` = 1, ``sym.lobes`` = 1 and ``sym.mode`` is
``SYM_SECONDARY``; stream 0 is then lobe 0's message and stream 1 lobe 1's.
Otherwise a split channel has one stream from the coherent data prompt, as a
split BOC(1,1) channel needs.

With ``sym.mode`` other than 0 a commit is refused with ``CFG_ERR_SYNC`` when
``int_len`` does not divide ``N0``, or, where stream 1 exists, ``N1``. So a
dump never spans two symbols once its boundaries lie on the symbol grid.

The search tolerances are global, in the combiner's register range.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``0x04004``
     - 7:0
     - ``tol_signed``
     - 64
     - tolerance of a signed search, in 1/256 of the window
   * - ``0x04004``
     - 15:8
     - ``tol_magnitude``
     - 80
     - tolerance of a search on magnitude, in 1/256 of the window

Other bits of ``SYNC_SEARCH`` read as zero. A search takes the tolerances when
it starts.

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
initialization clears the channel's state, stores the update's generation,
drops the channel's search request and search result, and sends a flush item
on the link. A set whose generation differs from the stored one, or of a
channel that has had no start initialization since reset, changes nothing.
Every update leaves towards the scheduler unchanged, except for a move
(below), which changes only its ``sync_toggle``, ``epoch_delta`` and
``sec_delta``.

The steps below apply to a paired set of the channel's generation, in the
order given. ``L`` is the set's ``int_len`` (0 taken as 1), ``K`` its
``sec_len`` (code 0's secondary length), ``x`` its ``sec_idx`` (code 0's
index of the integrated epoch, the last one for ``L`` above 1), and ``b`` its
boundary index ``chunk * 1024 + offset``.

Settings change
~~~~~~~~~~~~~~~

The unit keeps a copy of the synchronization fields (``sym``, ``bit_win`` and
``sec_win``) of each channel. The first set after a start initialization
stores them. A later set whose fields differ from the copy clears the
channel's state as a start initialization does, keeping the generation,
``seq`` and a pending move (the lane may not have applied it yet), drops the channel's search request and result, stores the new
fields, and sends a flush item on the link. The set then continues as the
first set of the run. A commit that leaves these fields unchanged changes
nothing here.

Moves
~~~~~

A move, of the epoch count or of code 0's secondary index, is pending from
the update that carries it until the first set of the channel's generation
with ``sync_applied`` set. That set ends the pending move before anything
else is decided for it. While a move is pending the unit makes no other move,
applies no search result and forms no symbol, because a second inversion of
``sync_toggle`` before the lane applies the first would cancel both.

An update that carries a move has every other delta at zero: ``sec_delta`` of
every code for an epoch move, and ``epoch_delta`` and ``sec_delta[1]`` to
``sec_delta[3]`` for a secondary lock. The loop passes the previous dump's
deltas on unchanged, so without this an epoch move after a secondary lock
would repeat the secondary move, and the other way round. An update that
carries no move leaves every delta as the loop sent it.

The lane applies a move at the start of the chunk after the update, when its
epoch count is 0 (a chunk is shorter than any epoch), discards the partial
sums and marks the next dump ``sync_applied``. An epoch move with
``epoch_delta = r`` puts the next boundary ``L - r`` epochs after the one
that carried the move.

Secondary-code search
~~~~~~~~~~~~~~~~~~~~~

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
     - Code 0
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
   * - GPS L1C, BeiDou B1C
     - the pilot with its 1,800-chip overlay
     - signed
     - none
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

The channel is searching while ``sym.sec_search`` = 1, it has no secondary
lock and ``K`` is at least 2. The search is signed when the channel's
``pll_type`` is ``PLL_FOUR_QUAD``, since the pilot's wiped prompt is then
positive once its secondary code is aligned. It works on magnitude when
``pll_type`` is ``PLL_COSTAS``, because the prompt's sign is then either
ambiguous by half a carrier cycle or carries the data bit.

Window
^^^^^^

The search works on ``sym_p0``, lobe 0's own term of the prompt, which equals
``sym_p`` for a single-lobe channel. The coherent prompt of a split channel
would not do, because before the lock lobe 1's pilot is wiped with a code of
its own, and the two lobes cancel on about half of the epochs.

Per channel the unit keeps two window buffers of 256 sign bits, the number
``n`` of signs in the open window, the index ``x0`` of its first set, the
index ``xn`` expected next, and which buffer is open. A set of a searching
channel with no move pending is a window set when ``L`` = 1 and ``x < K``.
For any other set of a searching channel ``n`` becomes 0. For a window set:

1. If ``n`` is not 0 and ``x`` differs from ``xn``, ``n`` becomes 0.
2. If ``n`` is 0, ``x0 = x``.
3. Sign bit ``n`` of the open buffer is 1 when ``sym_p0`` is negative, else
   0. ``n`` rises by one and ``xn = x + 1``, less ``K`` when it reaches
   ``K``.
4. When ``n`` reaches ``W`` the window is complete. The channel's search
   request becomes (generation, buffer, ``x0``, ``sec_base``, ``K``,
   signed or magnitude, ``W``), replacing a request of the channel not yet
   taken by the engine. The other buffer opens and ``n`` becomes 0.

A window set, and every other set of a searching channel, forms no symbol and
takes no part in bit synchronization.

Scores
^^^^^^

The engine takes one request at a time, in an order that is not specified,
and every request is taken within ``CHANNELS`` searches. ``c(i)`` is the chip
at bit ``sec_base + (i mod K)`` of the channel's secondary memory, read when
the engine takes the request, and ``s_i`` the window's sign bit ``i``. The
lane wiped sign ``i`` with ``c(x0 + i)``, so ``r_i = s_i xor c(x0 + i)`` is
the received sign. Hypothesis ``h`` (0 to ``K - 1``) says that the true chip
of that epoch is ``c(x0 + i + h)``. Its score is

* signed: the number of ``i`` from 0 to ``W - 1`` with
  ``r_i = c(x0 + i + h)``;
* on magnitude: the number of ``i`` from 1 to ``W - 1`` with
  ``r_i xor r_(i-1) = c(x0 + i + h) xor c(x0 + i - 1 + h)``.

The differential form is blind to the data bit, which changes the sign of a
whole run of epochs, and to the half-cycle ambiguity of a Costas loop. The
best score is the largest, ``h*`` the smallest hypothesis that reaches it,
and the second score the largest among the other hypotheses. With
``T = W - ((W * tol) >> 8)``, where ``tol`` is ``tol_signed`` or
``tol_magnitude``, the window locks when the best score is at least ``T`` and
the second score is below ``T``. A locked window leaves a search result
(generation, ``h*``, best and second score) for the channel. A window that
does not lock leaves nothing, and the next complete window is searched.

A wrong hypothesis of a signed search must score below ``T``, so the
tolerance must stay below the share of chips in which the code differs from
each of its other cyclic shifts over the window. On magnitude the score of
the right hypothesis loses one count for each data bit change in the window,
and a sign error costs two counts.

A start initialization or a settings change of the channel drops its request
and its result, and a search of the channel that is under way then leaves no
result. The tolerance of a search and the chips it reads are taken when the
engine takes the request, so the secondary memory of a running channel must
not be written while it searches.

Lock
^^^^

A set of a searching channel with no move pending, for which a search result
of the channel's generation exists, applies the result instead of the window
steps. The channel is secondary-locked, the update leaves with
``sync_toggle`` inverted and ``sec_delta[0] = h*``, a move is pending, the
result is consumed, ``n`` becomes 0, and an event record is written. The
relation between the lane's index and the signal does not change while the
lane's index runs on, so ``h*`` applies whatever number of dumps passed since
the window ended.

Search time
^^^^^^^^^^^

A search reads the channel's window and its eight words of secondary memory
and then takes ``W + K`` cycles plus a pipeline latency of at most 16
cycles, about 5.7 us at ``W`` = 256 and ``K`` = 2,048, so 80 queued
channels drain in about 0.46 ms. A lock therefore follows its window by the
queue time and one set. The search needs ``W`` dumps a window, for example
256 ms at 1 ms epochs and 2.56 s at 10 ms.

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

Symbol timing by histogram
~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``sym.mode`` = ``SYM_HISTOGRAM`` the bit edges of stream 0 come from the
signs of the prompt (GPS C/A, BeiDou B1I and other data-only channels, after
their secondary lock where code 0 has a secondary code). ``N = N0``, and bit
synchronization is off when ``N`` is 1. It assumes one primary epoch per
integration (``L`` = 1) until it locks. Per channel the unit keeps a position
``pos`` in the bit (0 to ``N - 1``), the previous prompt sign, and a
histogram of 32 bins of 5 bits with their total ``T`` (8 bits). The sign of a
dump is 1 when ``sym_p`` is negative.

For every set of a channel that is not searching, while the channel is not
bit-locked and ``N`` is at least 2, a set with ``L`` other than 1 only drops
the previous sign. Otherwise the steps below use ``pos``:

1. If a previous sign exists and differs from this one, ``h[pos]`` rises by
   one, saturating at 31, and ``T`` rises by one, saturating at 255.
2. The bin wins when, after step 1, ``h[pos] >= Wb`` and ``2 * h[pos] > T``.
   The channel is then bit-locked, this dump is the first of a bit (``pos``
   becomes 1, the bit position of its boundary), and an event record is
   written.
3. Otherwise ``pos`` advances by one, wrapping from ``N - 1`` to 0, and the
   sign is stored as the previous sign.

Once locked, the histogram is no longer updated. The unit sums ``sym_p`` and
``sym_dp`` over the dumps of each bit, starting with the dump that won, and
follows the bit position of every boundary. For a set of a bit-locked
channel:

1. ``E = L - delta`` when a move is pending and the set has
   ``sync_applied`` set, else ``E = L``. The boundary's bit position is
   ``p = (pos + E) mod N`` and becomes ``pos``. A set with
   ``sync_applied`` ends the pending move.
2. The sums take the set's ``sym_p`` and ``sym_dp``.
3. If ``p`` = 0 the boundary is a bit edge, the symbol is complete (see
   symbols) and the sums restart.
4. Otherwise, if ``L`` is greater than 1, no move is pending and
   ``r = p mod L`` is not 0, the unit moves the epoch count: the update
   leaves with ``sync_toggle`` inverted and ``epoch_delta = r``, the move is
   pending with ``delta = r``, and the sums restart.

Software lengthens a locked channel's integrations by a commit of ``int_len``,
which must divide ``N``.

Symbol timing from the secondary phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``sym.mode`` = ``SYM_SECONDARY`` the symbol edges come from code 0's
secondary phase (Galileo E1-B and E5, GPS L5 and L1C, BeiDou B1C and B2a).
The channel is aligned once it has a secondary lock, or from its first set
when ``sym.sec_search`` = 0, because software then starts code 0 at its
index. No histogram runs on a pilot channel, whose wiped prompt has no sign
changes.

The data code follows code 0, so its index is known at every epoch. The set
carries each lobe's data index ``d_l`` (``data_idx``), the index of the
integrated epoch in lobe ``l``'s data code, or code 0's index where that data
code has no secondary code. Stream ``s`` uses lobe ``s``'s data index and its
own length ``N_s``. A boundary lies on a symbol edge of stream ``s`` when
``p_s = (d_s + 1) mod N_s`` is 0, so every dump is a symbol when ``N_s`` is 1.
``N_s`` must divide the data code's length where that code has a secondary
code, and code 0's length otherwise.

For every set of an aligned channel that is not searching:

1. A set that ends a pending move adds nothing to the sums. A set that meets
   a pending move without ending it does nothing.
2. ``r = p_0 mod L``. If ``r`` is not 0 and no move is pending, the boundary
   is off the grid. The unit moves the epoch count with ``epoch_delta = r``,
   the move is pending with ``delta = r``, and every open symbol is dropped.
   Nothing else is done for the set.
3. Otherwise, for each stream: an open symbol's sums take the set's values,
   and when ``p_s`` is 0 the open symbol is complete (see symbols) and a new
   symbol opens at ``b``.

A symbol is open from an edge until the next, and a stream has no open symbol
after a start, a settings change, a lock or a move. So the first symbol of a
stream after any of these is the first whole one.

Symbols
~~~~~~~

Per stream the unit sums, over the dumps of a symbol, the pilot value
``sym_p`` (stream 0 only) and the stream's data value: ``sym_dp`` for
stream 0 of a channel with one stream, ``sym_dp0`` for stream 0 and
``sym_dp1`` for stream 1 of a channel with two. Sums are 24 bits and wrap.
A symbol's soft value is its data sum when the set's ``data_en`` is 1, and
its pilot sum otherwise (a data-only channel). A symbol's first sample is
the boundary sample ``b`` of the channel's set before the symbol's first set:
the edge in secondary mode and after the first bit in histogram mode, and
for the bit that starts with the winning set, the boundary of the set before
it.

Every complete symbol is sent on the symbol link, and also written as a
symbol record when ``sym.out`` is 1 (``seq`` advances only then). Its
polarity is known when ``sym.mode`` is ``SYM_SECONDARY`` and ``pll_type`` is
``PLL_FOUR_QUAD``, because the pilot then fixes the carrier phase.

Symbol link
~~~~~~~~~~~

``symbols`` carries one item in a cycle at most, with no ready, so the link
never stalls the unit. The decoder takes every item.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``flush``
     - 1
     - a flush item: only ``ch`` and ``gen`` are valid and the rest is zero
   * - ``ch``, ``gen``
     - 7, 2
     - channel and its generation
   * - ``lobe``
     - 1
     - stream, 0 or 1
   * - ``polarity``
     - 1
     - the symbol's polarity is known
   * - ``sec_idx``
     - 11
     - code 0's secondary index of the symbol's last epoch, the ``sec_idx``
       of the set that completed it
   * - ``index``
     - 42
     - stream sample index of the symbol's first sample
   * - ``value``
     - 24
     - soft value, signed

A flush item is sent at every start initialization and every settings change
of the channel. Items of one channel leave in the order of its sets, and the
items of one update leave in this order: the flush item, stream 0's symbol,
stream 1's symbol.

Records
~~~~~~~

A symbol record and an event record are two beats on ring ``RING_SYM``. The
header carries ``rec_type`` 3, ``length_beats`` 2, the channel, the
generation and the channel's ``seq``, which counts the channel's records of
both kinds from 0 after each start initialization.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Symbol record (flags bit 0 = 0)
     - Bit-lock event (flags bit 0 = 1)
   * - 0
     - 63:0
     - header
     - header
   * - 0
     - 105:64
     - ``b`` of the set that completed the symbol
     - ``b`` of the winning set
   * - 1
     - 23:0
     - pilot sum (zero on stream 1)
     - ``pos`` of the winning bin (bits 4:0)
   * - 1
     - 47:24
     - data sum of the stream
     - ``h[pos]`` (bits 28:24)
   * - 1
     - 55:48
     - ``N`` of the stream
     - ``T``
   * - 1
     - 66:56
     - link ``sec_idx``
     - zero
   * - 1
     - 67
     - link ``polarity``
     - zero
   * - 1
     - 111:70
     - link ``index``
     - zero

A secondary-lock event has flags bits 0 and 2 set, carries ``b`` of the set
that applied the lock in beat 0 bits 105:64, and carries ``h*`` in beat 1
bits 10:0, the best score in bits 27:16, ``K`` in bits 43:32, the second
score in bits 59:48 and ``W`` in bits 72:64. Flags bit 1 is 1 in a record
whose channel, after the set, is bit-locked (histogram mode) or aligned
(secondary mode), and flags bit 3 is the record's stream.
All other bits are zero. An event record is always written, whatever
``sym.out`` says. The records of one update leave in the order event record,
stream 0's symbol, stream 1's symbol.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a window completes while the channel's previous request waits
     - the new request replaces it
   * - a window completes while the engine searches the channel's previous
       window
     - the search goes on with the copy it took, and the new request waits
   * - a result exists while a move is pending
     - it waits until the move ends, and the set that ends it applies it
   * - a start initialization meets a queued request, a search under way or
       a result
     - all three are dropped, and a lock's update that meets the start is
       dropped by the scheduler as stale
   * - an epoch move falls due while a move is pending
     - no move is made
   * - a set with ``sync_applied`` that meets the window conditions
     - the pending move ends first, so the set is a window set
   * - a host write to the secondary memory of a channel being searched
     - the search sees the old or the new bit and its outcome is not
       specified
   * - the secondary memory is busy when the engine reads
     - the engine waits, and no update waits for it
   * - a symbol completes on both streams and an event in one update
     - the records and link items leave in the order given above

Order and timing
~~~~~~~~~~~~~~~~

The unit takes an update from the loop when it holds none, and offers it to
the scheduler together with its records, if it has any. It takes the next
update only after the scheduler, and the record port for every record, have
accepted. An update with no record is offered within 6 cycles of its take,
and each record adds at most two cycles once the record port accepts. The
loop answers one set per 20 cycles, so the unit never limits the rate. The
search engine never delays an update.

Reset
~~~~~

A core reset clears every channel's state, the search requests and results
and the engine, and drops the update in progress. No update is taken and no
update, record or link item is offered while ``rst_n`` is low.
