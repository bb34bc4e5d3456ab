Decoder front microarchitecture
-------------------------------

``rb_dec_front`` takes the symbol link and the stream commits, scales and
stores every symbol of an enabled stream, cuts frames and continuous windows
and queues them as jobs for the job unit. Link items and commits enter a
four-entry FIFO in arrival order, one entry per cycle. An entry holds the link
item (with its stream number and magnitude already formed) and the commit of
the same cycle, with the settings that the register unit shows for it. The
entry's item is handled before its commit, which gives the order that the
specification requires when both name one stream.

Each entry passes through four stages. Stage 0 takes it from the FIFO and
reads the stream's state word. Stages 1 to 3 compute, and stage 3 writes the
state word, writes the symbol into the symbol memory, applies flushes and
commits and decides the alignment. A job made in stage 3 enters the queue in
stage 4.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - issue, state RAM read, the stream's settings, its format's constants
       and its flushed bit looked up
   * - 1
     - state word (or the state after a flush), mean used, the position of
       its highest bit and the bit below it, three times the magnitude, mean
       difference, new hard-decision history, symbol
       address, write address less the distance back to a frame start,
       secondary index compare
   * - 2
     - soft value, new mean, pattern matches in both senses, position
       compares, next write address, the distance back wrapped into the
       region, symbol word read
   * - 3
     - alignment decision (``rb_dec_front_align``), state RAM write, symbol
       word written back, overwrite check against the queue, flushes and
       commits applied
   * - 4
     - job start made absolute, job queued or dropped on a full queue

Issue rules
~~~~~~~~~~~

A symbol item is issued only when stage 1 and stage 3 hold no symbol item
and stage 2 holds no item of the same stream. The state RAM and the symbol
memory are single-port RAMs, and these rules keep the state read of stage 0
off the state write of stage 3 and the symbol read of stage 2 off the symbol
write of stage 3. They also make sure that a stream's state is written back
before it is read again, so no bypass is needed. Flush items and commits are
issued without waiting. A symbol item waits behind a commit until the commit
has left stage 3, because the commit changes the settings that stage 0
reads. A symbol reads its stream's flushed bit when it is issued and compares
its stream with the flushes in stages 1 to 3, which set the bits only at the
end of stage 3.

The link's items of one update (flush, stream 0 symbol, stream 1 symbol)
arrive on three consecutive cycles and are issued on cycles 0, 1 and 3.
The state word of the stream 1 symbol is written 8 cycles after the flush
arrived, and its job is queued in the cycle after. The issue stage is busy
for four cycles of the eight or more that the synchronization unit takes for
an update, so the FIFO does not fill. In the unit tests, with an update every
8 cycles and commits in the same cycles as items, it never held more than
one waiting entry. An assertion checks that it never overflows.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Storage
     - Shape (full build)
     - Contents
   * - symbol memory
     - ``MEM_WORDS`` x 256 (eight 256 x 256 macros)
     - 64 soft values a word
   * - state RAM
     - 128 x 192 (three 128 x 64 macros), flops in the layout build
     - per stream: mean, write address, symbols seen (saturating at 31),
       hard-decision history, position in the frame or window, frame start,
       check skip, missed flag, the pending frame end (index, generation,
       polarity)
   * - job slots
     - ``JOBS`` x 64 (one 128 x 64 macro), flops in the layout build
     - generation, frame number, last index, inverted, polarity,
       ``pattern_missed``
   * - flops per stream
     - 112 x 51
     - settings (``enable``, ``format``, ``base``, ``size``), alignment mode,
       sense, miss count, frame number, and a bit that marks the stream as
       flushed
   * - flops per job slot
     - 128 x 27
     - stream, absolute start symbol, in use, overwritten, flushed

A flush does not write the state RAM. It sets the stream's flushed bit, and
the next symbol of the stream starts from the reset state instead of the RAM
word. ``STREAM_STATUS`` is read from the per-stream flops, so a lookup
answers in the next cycle without a RAM port. The front keeps its own copy
of each stream's settings, written when a commit reaches stage 3, so every
item is handled with the settings that were in force when it arrived.

A symbol write is a read of the word in stage 2 and a write of the whole
word in stage 3 with the new soft value in place, because the macros have no
bit mask. Job unit reads take the other cycles. ``mem_rd_ready`` is low while
stage 2 or stage 3 holds an enabled symbol, and read data follows a grant by
two cycles.

Frames and windows
~~~~~~~~~~~~~~~~~~

The position counts symbols from the start of the frame (from the candidate
while a pattern is confirmed). A pattern frame's last symbol passes before
its confirmation, so the index, generation and polarity of that symbol are
kept in the pending fields until the frame is confirmed. When the pattern is
as long as the frame, the frame after the confirmed one also ends on the
confirming symbol, and its job follows the first into the queue one cycle
later. A continuous window
ends with its last symbol, whose index, generation and polarity are kept
likewise, and its job is made when the position in the next window reaches
``2D``. The window's start is then the write address less ``2W + 2D``,
wrapped into the region. One pending window per stream is kept, which holds
for ``W`` of at least 65, and an assertion checks that a window never ends
while the one before it still waits for its job.

Job queue
~~~~~~~~~

``rb_dec_queue`` is a ring of ``JOBS`` slots with the compared fields in
flops. A symbol write is compared in stage 3 with every slot in use that is
neither overwritten nor flushed, and with the job in copy. A slot whose
stream and start match is marked overwritten and counted in ``ev_drop``. A
match on the job in copy pulses ``job_abort``. Only the stream's oldest
undecoded frame can match, because the write address reaches the start of
an older frame first. A flush or commit marks the slots of its streams
flushed in stage 3, and a job being queued in the same cycle is marked as it
enters. A flush of the stream of the job in copy pulses ``job_abort`` and
``ev_flushed``, unless ``job_copied`` comes in the same cycle.

The head slot is read into an offer register, with its stream and start, so
the job port is driven from registers and the stream's settings. The event
outputs are registered and follow their events by one cycle. An overwritten
head leaves the
queue without a count, since it was counted when it was overwritten. A
flushed head leaves with ``ev_flushed``. Neither waits for the job unit.
Overwritten and flushed jobs keep their slots until they reach the head, so
they count toward a full queue. No job is offered while a flush or commit
waits in the FIFO or the stages, while a job is in copy, or in a cycle with
a symbol write, so ``job_valid`` can fall without a take. While ``rst_n`` is
low, ``job_valid``, ``job_abort`` and ``mem_rd_ready`` are held low and no
link item or commit is taken.

Choices the specification leaves open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome in this design
   * - overwritten or flushed job behind the head
     - keeps its slot until it reaches the head, so it counts toward a full
       queue
   * - flush or commit while a job is copied
     - takes effect when it reaches stage 3, a few cycles after it arrived,
       and a copy that ended before that is decoded
   * - generation and polarity of a continuous window
     - those of the window's last symbol, as its index
   * - frame number of a frame dropped on a full queue
     - used, so the next frame takes the next number
