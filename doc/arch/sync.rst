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

The state word (``sync_state_t``, 299 bits used) lives in an ``rb_ram_sp``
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
     - 23
     - copy of ``sym``, ``bit_win`` and ``sec_win``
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
