Decoder job path microarchitecture
----------------------------------

``rb_dec_job`` takes one job at a time from the front, copies its symbols
into the job buffer and then decodes its parts in order, one engine at a
time, writing one record per part. It holds four pieces: the copy
(``rb_dec_feed``), the part sequencer in ``rb_dec_job`` itself, the
continuous window state (``rb_dec_window``) and the record builder
(``rb_dec_record``). A job is accepted only when the sequencer and the copy
are both idle, so exactly one job is in copy or in decoding.

.. list-table::
   :header-rows: 1

   * - Storage
     - Shape
     - Contents
   * - job buffer
     - ``rb_ram_sp`` 256 x 32
     - eight soft values a word, inversion applied, in the engines' order
   * - saved metrics
     - ``rb_ram_sp`` 128 x 448
     - 64 seven-bit metrics per stream, row ``stream``
   * - window flags
     - flops, one set per stream
     - pair phase, poor count, slip mark, row written, last window 65,535
   * - part bits
     - flops, 768
     - the bits of the part in hand, cleared at its start
   * - sequence numbers
     - flops, 16 bits per channel
     - ``seq`` of the channel's next record

Copy
~~~~

The address generator walks the frame's sections in order and produces one
frame offset a cycle. Uncoded sections and continuous windows count up. An
interleaver section keeps an inner and an outer counter and a running sum:
the inner step adds the stride (``columns`` for a section written by rows,
``rows`` for one written by columns) and the outer step restarts the sum at
the next outer index, so no offset is multiplied. The last offset of every
interleaver section is ``rows * columns - 1``, which gives the next
section's start. A row-mask split walks the section twice and keeps, on the
first pass, the symbols of rows whose bit of ``split`` is 0 and, on the
second, those whose bit is 1. Buffer order is then read order in every
case, codeword 0's share ahead of codeword 1's, and the buffer position at
which each part starts is recorded for the sequencer.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - generate
     - frame offset, keep or skip for the row mask
   * - wrap
     - ``start + offset`` and ``start + offset - R`` in parallel
   * - read
     - the sum that stays below the region's end, word address presented to
       the symbol memory
   * - return
     - the returned word registered with its lane from an eight-entry FIFO
   * - select
     - one soft value picked by lane, negated in an inverted frame
   * - pack
     - eight values written to the buffer as one word

The generator and the wrap and read stages advance together and hold while
the symbol memory does not grant the read or eight reads are in flight. An
abort clears the stages, and the copy waits for the reads in flight to
return, discarding them, before the next job is taken. ``job_copied`` is
raised in the cycle after the last buffer write unless ``job_abort`` is
asserted in the same cycle, in which case the job is abandoned.

Parts
~~~~~

After the copy the sequencer takes the parts in order. For each it selects
the section and code slot, then registers the engine, the bit count, the
step count and the buffer start. The engine select is an enumeration of the
record's ``kind`` codes (hard decisions, Viterbi, binary LDPC, GF(64)).
Uncoded sections are read back from the buffer by the sequencer, one bit a
cycle. A code slot of type none, which only a slot changed under an enabled
stream can bring, is given to the hard-decision path with no bits, so the
part ends at once with an empty record of kind 0.

.. list-table::
   :header-rows: 1

   * - Part
     - Engine start
     - Bits
   * - uncoded
     - none, one buffer read per symbol
     - ``length``
   * - convolutional codeword
     - block, ``k + 6`` steps from state 0
     - ``k``
   * - binary LDPC codeword
     - code slot and column 0's buffer position
     - ``n - m``
   * - GF(64) LDPC codeword
     - code slot and the buffer position of symbol 0's first soft value
     - ``6(n - m)``
   * - continuous window
     - window, ``W + D`` steps from buffer position ``ph``
     - ``W``

The engines' buffer reads and bit writes pass only while the selected
engine runs. The record is sent when the engine reports done, and the next
part is selected when its last beat is taken. A binary or GF(64) codeword
whose engine reports done with a non-zero syndrome raises ``ev_fail``.

Continuous windows
~~~~~~~~~~~~~~~~~~

The window state of the job's stream is read when its part is selected. A
window starts from zero metrics when it is window 0 after a flush, when
the stream slipped on its previous window, or when no window of the stream
was decoded since reset. Window 0 is recognized by its frame number 0,
except when the stream's last decoded window was 65,535, in which case the
number has wrapped and the saved state is kept. When the engine reports
done, the cost is compared with ``slip_cost`` and the poor count, phase,
slip mark and saved metrics are written back. A slipped stream's row is
not written, because its next window starts from zero.

Records
~~~~~~~

The record builder takes the part's fields when the engine is done and
offers the header beat two cycles later. The channel's ``seq`` is read then
and incremented when the last beat is taken. ``ev_frame``, ``ev_fail`` and
``ev_slip`` are registered, so each is seen one cycle after its event.

Cycle counts
~~~~~~~~~~~~

The copy takes one cycle per symbol plus a fixed overhead. Measured in the
unit testbench on the L1C-like frame (52 uncoded symbols, then a 38 x 46
interleaver of two binary codewords, 1,200 and 548 symbols, split by count)
with a two-cycle symbol memory and no stalls:

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
   * - copy, acceptance to ``job_copied``
     - 1,812
   * - decoding outside the engines (the uncoded part, part selection and
       the record beats of all three parts)
     - 81
   * - record beats offered (3, 7 and 5 beats)
     - 15

Limits
~~~~~~

The job carries no mark of a flush, so two cases follow the frame number
only. When window 0 after a flush is dropped, the next window starts from
the state the stream had before the flush. When a stream's window 0 after
the wrap past 65,535 is dropped and the stream is then flushed, its new
window 0 keeps the old state.
