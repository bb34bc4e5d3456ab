Lane
----

rb_lane correlates one job at a time, a job being one channel's chunk. It
runs one lobe pass for a single-lobe channel and two for a split channel,
lobe 0 first. Each pass reads the chunk's 32 ring words of its stream and
one window of pilot and data chips from the code generator, and processes
four samples a cycle, so a pass lasts 256 cycles. The arithmetic is that of
the lane arithmetic section. After the last pass the lane presents the
writeback and, when the chunk holds an integration boundary, the dump.

The lane holds up to two jobs: the one being processed and the next one,
whose set-up, chip request and first ring reads run while the current pass
drains. When the next job is given early enough, a pass follows the previous
one with no idle cycle. The table below gives the conditions.

Unit parameters
~~~~~~~~~~~~~~~

==========================  ===================================================
Parameter                   Meaning
==========================  ===================================================
``LANE``                    lane number, used by the checker only
``RING_CREDITS``            ring words requested and not yet consumed, at most
                            (default 4)
==========================  ===================================================

Ports
~~~~~

===========  ==========  =====================================================
Port         Modport     Meaning
===========  ==========  =====================================================
clk, rst_n   in          core clock and synchronous reset
job          lane        ``rb_job_if`` from the scheduler
writeback    lane        ``rb_writeback_if`` to the scheduler
dump         lane        ``rb_dump_if`` to the combiner
ring         requester   ``rb_ring_rd_if`` to the ring unit
chip         lane        ``rb_chip_if`` to the code generator
===========  ==========  =====================================================

While ``rst_n`` is low the lane drives ``job.ready``, ``writeback.valid``,
``dump.valid``, ``ring.req_valid`` and ``chip.req_valid`` low and drops every
job it holds. No ring response or chip beat of a request made before a
reset may arrive after it, which holds because the ring unit and the code
generator share the core reset and drop such requests.

Job acceptance
~~~~~~~~~~~~~~

``job.ready`` is high when the lane holds fewer than two jobs and its set-up
stage is free. It falls only after a transfer, so it stays high until a job
is given. Set-up takes 21 cycles from the transfer, during which ``ready``
is low. A job occupies its place from its transfer until its writeback is
taken, so ``ready`` can rise in the cycle after that handshake. Counted as
transfers less writebacks taken, a lane therefore never holds more than two
jobs. The ``first`` field of the job is not used.

Passes
~~~~~~

Every pass issues one chip request and 32 ring word requests, in job order
and, for a split channel, lobe 0 before lobe 1. The stream of each pass
follows the lobe table of the channels section. Ring word ``w`` of a pass of
chunk ``k`` is word position ``32k + w``, requested for ``w`` = 0 to 31 in
order. The lane never has more than ``RING_CREDITS`` words requested and
not yet consumed, so its response buffer cannot overflow. A word is
consumed when the last of its eight four-sample groups enters the datapath.

A pass uses IF rate ``if_rate_lo`` for lobe 0 and ``if_rate_hi`` for lobe 1.
A single-lobe channel's pass is lobe 0.

Chip requests
^^^^^^^^^^^^^

The chip request of a pass has these fields. ``j`` is the pass's pilot code
(0 for lobe 0, 2 for lobe 1) and ``j + 1`` its data code.

=======================  =====================================================
Field                    Value
=======================  =====================================================
``req_ch``               the job's channel
``req_pilot_slot``       ``pilot_slot0`` or ``pilot_slot1``
``req_data_slot``        ``data_slot0`` or ``data_slot1``
``req_data_en``          ``data_en``
``req_start``            ``(idx - 2) mod L``, from the chunk's starting state
``req_beats``            9 (288 chips)
``req_pilot_lfsr``       the context's LFSR state of code ``j``
``req_data_lfsr``        the context's LFSR state of code ``j + 1``
``req_capture``          ``(idx' - 2) mod L``, with ``idx'`` the prompt chip
                         index written back
``req_*_sec_base``,      ``sec[j]`` and ``sec[j+1]`` of the configuration
``req_*_sec_len``
``req_*_sec_idx``        ``sec_idx[j]`` and ``sec_idx[j+1]`` after any
                         alignment of the chunk
=======================  =====================================================

The lane reads chip ``i`` of the window, ``0 <= i < 288``, as chip
``(req_start + i) mod L`` and bit ``i mod 32`` of beat ``i / 32``. Every tap
of the chunk lies in chips ``idx - 2`` to ``idx + 258``. It takes the
three secondary chips with the first beat, bit 0 for the epoch before
``req_*_sec_idx``, bit 1 for that epoch and bit 2 for the epoch after, and
the LFSR states at ``req_capture`` with the last beat. These states are
written back for code ``j`` and, when ``data_en`` is set, for code ``j + 1``,
so a RAM code's state is written back as the zero that the code generator
returns. Code ``j + 1`` is written back as zero when ``data_en`` is clear.
The states of codes 2 and 3 of a single-lobe channel are written back
unchanged.

The lane issues the chip request of a pass only when one of its two chip
buffers is free, and a pass enters the datapath only when all nine beats of
its window have arrived.

Overrun
^^^^^^^

A ring word returned with ``resp_overrun`` reads as zero and is correlated
like any other word. The writeback's ``overrun`` is set when any word of any
pass of the job was overwritten. For the integration flags, a word counts
for the old integration when any of its samples lies before the boundary and
for the new one when any lies at or after it, in either lobe.

Writeback and dump
~~~~~~~~~~~~~~~~~~

The lane loads the writeback, and the dump when the chunk holds a boundary,
in one cycle, once the job's last pass has completed and both output
registers are empty. ``valid`` then stays high on each, with its payload
stable, until its own ``ready``. The two handshakes are independent. The next
job's results wait until both have completed, and the datapath stalls only
if a third pass completes meanwhile.

The writeback carries the job's ``ch``, ``gen`` and ``chunk``, ``boundary``
when an integration boundary fell in the chunk, ``overrun`` as above, and
the new dynamic state. The dump fields are these.

==================  ==========================================================
Field               Value
==================  ==========================================================
``ch``, ``gen``     those of the job
``chunk``,          the boundary sample ``n_b`` as chunk and offset; see the
``offset``          end-of-chunk wrap below
``split``           ``split`` of the configuration
``saturated``       per lobe, any clamp in the closed integration
``overrun``         an overwritten word in the closed integration
``sync_applied``    an alignment was applied since the previous dump
``sym``,            ``sym``, ``bit_win``, ``sec_win`` and ``data_en`` of
``bit_win``,        the configuration
``sec_win``,
``data_en``
``data_sec``        per lobe, 1 when the lobe's data code (code 1 for lobe
                    0, code 3 for lobe 1) has a secondary length other
                    than 0
``sec_idx``         the secondary indices of the closed integration's last
                    epoch (after any alignment, before the advance)
``code_idx``,       the reduced prompt code phase ``P(n_b)`` of the boundary
``code_frac``       sample
``ctl``             the job's loop-owned word
``cfg``             the job's ``loop_cfg_t``
``sums``            the closed integration sums, lobe 1 as its own context
                    sums for a single-lobe channel (zero after a start)
==================  ==========================================================

End-of-chunk wrap
^^^^^^^^^^^^^^^^^

When ``P + 1023 r`` is below ``L * 2^32`` but ``P + 1024 r`` is not, the
written-back phase is reduced although no sample of the chunk wraps. The
lane counts this wrap in the chunk: the epoch count and the secondary
indices advance in the writeback, and when the integration closes, all 1,024
samples are ``pre``, the writeback has ``boundary`` set, new sums of zero and
clear flags, and the dump carries chunk ``k + 1``, offset 0 and the written
back code phase. The integration boundary is then sample 0 of the next
chunk.

Timing
~~~~~~

==============================================  ==============================
Quantity                                        Cycles
==============================================  ==============================
job transfer to ``chip.req_valid``              24
last beat of a window to the pass's first       1
group, when the pass is next and its first
ring word has arrived
last group of the job to writeback ``valid``    10
idle cycles between passes of different         0 to 1 (measured)
channels, with the next job given at least
190 cycles before the current pass ends, the
code generator answering within 160 cycles
and the ring within 24
==============================================  ==============================

A channel's next chunk cannot be dispatched before the writeback of its
current one, so consecutive jobs of one channel are separated by the
writeback, the set-up and the chip window of the new job (about 90 cycles
with a code generator answering in 40).

Where requests meet
~~~~~~~~~~~~~~~~~~~

=================================================  ===========================
Requests                                           Outcome
=================================================  ===========================
job transfer in the cycle a writeback completes    both take effect; the new
                                                   job is held as the next
writeback and dump ``ready`` in different cycles   each completes on its own;
                                                   the next results load
                                                   after both
a job of a channel whose earlier job the lane      never happens; the checker
still holds                                        flags it
=================================================  ===========================
