Ring buffers
------------

rb_ring writes the groups of each band into a ring of 16,384 samples and
serves ring words to the lanes and to the acquisition snapshot. Each ring is
512 words of 256 bits held in two 256-word macros, even ring words in macro 0
and odd ones in macro 1. The unit also keeps every stream's written count and
origin tick and detects reads of overwritten words.

Unit parameters and ports
~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ======  ===================================================
Port                  Dir     Meaning
====================  ======  ===================================================
clk, rst_n            in      core clock and synchronous reset
l1_group              sink    rb_group_if, L1 groups from the intake
e5_group              sink    rb_group_if, E5 groups from the intake
lane_rd[LANES]        server  rb_ring_rd_if, one read port per lane
snap_rd               server  rb_ring_rd_if, the snapshot read port
status                ring    rb_ring_status_if, counts and restarts
overrun_count         out     reads answered with ``resp_overrun``, 32 bits,
                              wraps
irq_overrun           out     one-cycle pulse for every cycle with at least
                              one such read
====================  ======  ===================================================

``LANES`` is the number of lane read ports. The group sinks hold ``ready``
high whenever ``rst_n`` is high, so a group is never refused out of reset.

Stream words and ring words
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Word position ``p`` of a stream holds its samples ``32p`` to ``32p + 31``,
sample ``32p + k`` in bits ``8k+7`` to ``8k``. Group ``g`` of the word, the
``g``-th group of the stream counted from its start modulo 4, fills bits
``64g+63`` to ``64g``. The ring depth ``D`` is 512 words for L1 and E5 and 256
words for E5L and E5U. Position ``p`` is held in ring word ``r``:

==========  ==========================
Stream      Ring word ``r``
==========  ==========================
L1          ``p mod 512`` of the L1 ring
E5          ``p mod 512`` of the E5 ring
E5L         ``p mod 256`` of the E5 ring
E5U         ``256 + (p mod 256)`` of the E5 ring
==========  ==========================

Ring word ``r`` is in macro ``r mod 2`` at address ``r div 2``.

Stream state
~~~~~~~~~~~~

Per stream the ring keeps a written word count ``W``, the origin tick and a
running flag. The status port shows them as follows.

============  ==================================================================
Field         Meaning
============  ==================================================================
written[s]    ``32 * W``, samples of stream ``s`` written since its start
origin[s]     tick of sample 0 of stream ``s``
running[s]    stream ``s`` has started and not been stopped since
restart[b]    one-cycle pulse when a stream of band ``b`` starts
e5_mode       E5 mode of the E5 streams being written, E5_FULL_BAND after reset
============  ==================================================================

A group starts its stream when its ``restart`` flag is 1 or its stream is not
running. The ring then discards the stream's partial word, sets ``W`` to 0,
takes the group's tick as the origin, sets ``running`` and makes the group
samples 0 to 7. A group of an E5 stream that belongs to the other E5 mode
(E5 in sideband mode, E5L or E5U in full-band mode) also changes ``e5_mode``
and stops the streams of the old mode (their ``running`` and ``W`` clear).
A group taken in cycle ``t`` shows these changes and the ``restart`` pulse in
cycle ``t+1``. In sideband mode E5L and E5U start separately, so a mode change
gives two ``restart`` pulses on the E5 band.

The fourth group of a word is written into its macro in the cycle after it is
taken, and ``W`` increases by one in the cycle after the write. When a group
starts the stream in the cycle of that write, the start wins and the word is
not counted. ``rst_n`` stops every stream and clears every count. The macros
keep their contents, which are never read as data until written again.

The ring judges a stream's contiguity from the ``restart`` flag alone. The L1
port may carry any pattern of valid samples, so the tick spacing of groups is
not fixed, and the intake marks every gap with ``restart``, as its section
describes.

Reads
~~~~~

A request gives a stream and a word position. Every read port holds a queue of
two requests, and ``req_ready`` is high while ``rst_n`` is high and the queue
has room, so a request in the first cycle after reset is taken. A port answers
each request with one ``resp_valid`` cycle that carries ``resp_data`` and
``resp_overrun``, in the order of the requests. The response comes at least
three cycles after the request is taken and cannot be stalled.

A read of position ``p`` of stream ``s`` is judged with ``W`` as it stands in
the cycle before its ``resp_valid`` (``written[s]`` in that cycle, divided by
32). It returns the word written at position ``p`` in the stream's current run
when

    ``W >= 32`` and ``W - D <= p < W``

and otherwise zero data with ``resp_overrun`` = 1. The count used is the one
after every write that preceded the read's macro access. A write in the cycle
of the access goes to the other macro of the ring, and it cannot change the
outcome, because positions ``p`` and ``p + D`` always share a macro. A read
of a word that is being overwritten therefore returns either the old word
with ``resp_overrun`` = 0 or zero with ``resp_overrun`` = 1, and never the
new word.

A request for ``p >= W`` while ``W >= 32`` is a requester error, which the
bound checker reports. Its answer is zero with ``resp_overrun`` = 1. While
``W < 32`` no chunk of the stream is complete, so every read of the stream
belongs to a job of an earlier run, and the answer is zero with
``resp_overrun`` = 1. This covers reads in flight across a restart, an E5 mode
change or a core reset. A read judged after its stream restarted is judged
against the new run, and the first chunk of the new run, of 32 words, takes
at least 5,120 core cycles, so a job of the old run has finished before any
of its positions can be answered from the new run.

``overrun_count`` counts every response with ``resp_overrun`` = 1 on any port,
within two cycles of the response, and ``irq_overrun`` pulses two cycles after
each cycle that has one. Both are cleared by ``rst_n``.

Arbitration
~~~~~~~~~~~

Each of the four macros serves one access per cycle. A macro write goes
first, so a read waits while its macro is written. The head requests of the
lane ports that need the macro are served round robin, starting after the
lane served last by that macro. The snapshot port is served only when no lane
head needs the macro, so tracking never waits for it. Each port has one
request at the head of its queue, and requests to different macros from
different ports are served in the same cycle.

The writes take one access per 160 cycles per band at the full-band rate. The
lane demand is 0.30 words a cycle on the L1 ring and 0.40 on the E5 ring
against two accesses a cycle per ring.

Where requests meet
~~~~~~~~~~~~~~~~~~~

==========================================  =======================================
Requests                                    Outcome
==========================================  =======================================
group write and read on one macro           the write first, the read waits a cycle
read of the ring word being overwritten     the old word, or zero with the flag,
                                            never the new word
two lane ports on one macro                 round robin among the lanes
lane port and snapshot port on one macro    the lane first
L1 and E5 groups in one cycle               both are taken, the rings are separate
restart group and a word write of the       the restart wins, the word is not
same stream in one cycle                    counted
read in flight across a restart             judged against the new run, so zero
                                            with the flag while ``W < 32``
==========================================  =======================================
