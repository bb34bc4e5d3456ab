Synchronization unit microarchitecture
--------------------------------------

``rb_sync`` holds one update at a time and runs it through a five-stage
pipeline. A register keeps the last discriminator set that the loop took,
reduced to the fields that synchronization uses (``sync_set_t``): the
channel, generation, boundary index, the synchronization settings, ``split``,
``data_en``, both data indices, ``int_len``, code 0's secondary base, length
and index, whether the PLL is a four-quadrant loop, and the five prompt
terms. When the loop offers its next update the unit takes it, marks it as
the answer to that set (or to a start initialization when no set was taken
since the previous update) and reads the channel's state word. The search
engine (``rb_sync_search``) runs beside the pipeline and never stalls it.

Update pipeline
~~~~~~~~~~~~~~~

The stages of ``rb_sync_step`` advance every cycle. Only the offer waits,
for the scheduler and the record port.

.. list-table::
   :header-rows: 1

   * - Cycle after the take
     - Stage
     - Work
   * - 0
     - take
     - update and paired set registered, state word read from the RAM
   * - 1
     - read
     - state word registered, generation and settings compared, bit
       position plus the set's epochs less a landing move's delta, upper
       half of each stream's data position reduced modulo ``N_s``, result
       of the channel looked up in the engine
   * - 2
     - decode
     - state after a settings change, pending move, searching, modes, bit
       position modulo ``N0`` (nine-step remainder), lower half of the data
       positions (six steps), histogram bin selected, open window word read
   * - 3
     - prepare
     - grid remainder ``p mod L`` (five steps), lock and window decisions,
       histogram increment and win test, window count and indices, the three
       24-bit symbol sums
   * - 4
     - step
     - next state word, moves, records and link items chosen; window word
       written back with the new sign bit, search request, drop and consume
       presented to the engine
   * - 5 on
     - offer
     - update, records and link items offered; state word written

Each remainder is an ``rb_sync_remainder`` leaf, a restoring divider of one
value bit per step that can start from a partial remainder, so the 12-bit
data position ``d + 1`` is reduced in two halves of six steps in the read and
decode stages. No path crosses more than one remainder or one adder wider
than nine bits.

An update is offered in the fifth cycle after its take, when the scheduler
and the record port are ready. A record takes two cycles on the record port,
and link items leave one a cycle from the offer in the order flush, stream 0,
stream 1, with no stall. The update is released when the scheduler has taken
it, every record has been accepted and every link item has left, and the
next update can be taken in the following cycle. An update with ``R``
records and ``I`` link items therefore occupies the unit for
``5 + max(1, 2R, I)`` cycles when the scheduler and the record port accept
at once, six cycles for most updates and at most eleven. The loop answers
one set per 20 cycles, so the unit never limits the update rate.

The state RAM is read at the take and written in the first offer cycle. The
next take comes after the release, so the two never meet and no bypass is
needed. A flop per channel (``seen_q``) marks a channel whose state word was
written by a start initialization since reset.

State word
~~~~~~~~~~

The state word (``sync_state_t``, 300 bits used) lives in an ``rb_ram_sp``
of 320-bit words. The full build has 128 words in five 128x64 macros. A
build whose state fits within the wrapper's flop limit (the layout build
with eight channels) keeps one word per channel in flops.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``gen``, ``configured``
     - 2, 1
     - generation of the run, and whether the settings copy was stored
   * - ``settings``
     - 24
     - copy of ``sym`` without its reserved bits, ``bit_win`` and
       ``sec_win``
   * - ``seq``
     - 16
     - record counter
   * - ``moving``, ``delta``
     - 1, 5
     - pending move and its epoch delta
   * - ``sec_locked``
     - 1
     - secondary lock
   * - ``window``
     - 32
     - open buffer, count ``n``, first index ``x0``, next index ``xn``
   * - ``bit_locked``, ``prev_valid``, ``prev_sign``, ``pos``, ``total``
     - 1, 1, 1, 5, 8
     - histogram mode: lock, previous sign, bit position, total ``T``
   * - ``first0``
     - 42
     - first sample of stream 0's symbol, and before a bit lock the last
       set's boundary
   * - ``shared``
     - 160
     - histogram of 32 five-bit bins, or the symbol sums
       (``sync_sums_t``)

The histogram is needed only before the bit lock of histogram mode, and the
symbol sums only after it or in secondary mode. They share the 160-bit
field: the three 24-bit sums, stream 1's first sample and the two
open-symbol flags take its low 116 bits. The winning set writes the sums
over the histogram, and a settings change (which a change of mode is)
clears the field, so neither reading ever sees the other's bits. The step
reads and writes one bin, selected by the position, so no bin is searched.

Window buffers
~~~~~~~~~~~~~~

The two 256-bit window buffers of each channel are kept by the engine. The
decode stage of a searching channel reads the open buffer's word, the
prepare stage registers it, and the step stage writes it back with sign bit
``n`` set from ``sym_p0``, in the same cycle as the request of a window that
this sign completes. The buffer that a request names is not written again
until the other buffer has been filled, so the engine's read of a complete
window never meets the pipeline's write. The pipeline's access has priority
on the port. The result of the channel is looked up in the read stage and
registered in the decode stage. A result found by a set that changes the
settings is not applied, because the change drops it.

Records and link
~~~~~~~~~~~~~~~~

The step stage leaves one ``sync_output_t`` per update: the header fields,
the event's fields, and for each stream the link item fields with both sums
and ``N_s``. ``rb_sync_out`` keeps the records and link items still to send
as two three-bit masks and forms each beat from these fields when it is
offered, with ``seq`` counted up per record sent.

Moves
~~~~~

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
