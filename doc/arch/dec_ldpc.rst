LDPC engine microarchitecture
-----------------------------

``rb_dec_ldpc`` decodes one codeword at a time. A start latches the code
slot and the buffer offset of column 0. The engine then loads the ``n``
soft values from the job buffer into the posterior memory, one a cycle and
each shifted left by two bits, and
runs iterations. An iteration is a row pass over rows 0 to ``m - 1`` and a
syndrome pass over the whole list. After the last iteration the engine gives
bits 0 to ``k - 1`` on the bit port, one a cycle in column order, and pulses
``done_valid`` in the cycle after the last bit.

Memories
~~~~~~~~

The code memory (``rb_dec_ldpc_code``, 4,096 x 39 in two 2048x39 macros) is
placed in ``rb_dec`` and shared with the GF(64) engine. Word ``w`` holds
entries ``2w`` (bits 17:0) and ``2w + 1`` (bits 35:18). The engine reads it
through its code read port.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``code_want``
     - out
     - the engine reads in this cycle, so no host access is taken
   * - ``code_read``
     - out
     - read of word ``code_word``, low in a cycle with ``code_stall``
   * - ``code_word``
     - out
     - word address, 12 bits
   * - ``code_data``
     - in
     - the word, in the cycle after an unstalled read
   * - ``code_stall``
     - in
     - a host write merges in this cycle, and the read must be repeated

The engine's own memories are these.

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Contents
   * - posterior memory
     - 2,048 x 39, one 2048x39 macro
     - ``P(j)`` in bits 7:0 of word ``j``
   * - message memory
     - 2,048 x 39, one 2048x39 macro
     - ``E(e)`` of entries ``4w`` to ``4w + 3`` in bits 23:0 of word ``w``
   * - hard decisions
     - 1,200 flops
     - sign of ``P(j)``, written with every posterior
   * - row buffer
     - 32 x 19 flops
     - ``Q(e)`` and the column of each entry of the current row

The message memory is never cleared. The read pass takes every message of
the first iteration as 0, whatever the memory holds.

Row pass
~~~~~~~~

Each row is read and then written. The read pass fetches one entry a cycle
from the row's first entry. It does not know the row's length in advance, so
it runs on until the entry decode sees ``last``, and the one or two entries
fetched past it are dropped. A row that reaches 32 entries ends there even
without ``last``, so a faulty list cannot hang the engine.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - fetch
     - code memory word of the entry read
   * - decode
     - entry chosen from the word, column and ``last`` registered; message
       memory word read
   * - posterior
     - ``P(j)`` read; message chosen from the word (0 in the first
       iteration)
   * - extrinsic
     - ``Q = sat(P - E)`` registered
   * - magnitude
     - ``a = min(|Q|, 31)`` and the sign registered; ``Q`` and the column
       written to the row buffer
   * - minimum
     - ``min1``, ``min2``, the position of ``min1`` and the sign parity
       updated

The write pass starts in the cycle after the minimum stage has taken the
last entry. It reads the row buffer one entry a cycle, forms ``E`` from
``min1``, ``min2`` and the signs, and in the next cycle writes
``P = sat(Q + E)`` to the posterior memory and to the hard decisions.

The next row's fetch starts in the cycle after the last write-pass issue,
so its first posterior read falls two cycles after the last posterior write
of the row before. A column shared by two consecutive rows is therefore
always read with its new value, and no bypass is needed. A row of ``d``
entries takes ``2d + 5`` cycles.

The message memory has no write mask. The write pass gathers the messages of
one word in a register and writes the word when the next entry falls in
another word, or in the first free cycle of the syndrome pass for the last
word. Entries are written in list order, so the entries of a gathered word
that belong to the next row are read by that row's read pass before the word
is written, and find the values of the iteration before.

Syndrome pass
~~~~~~~~~~~~~

The syndrome pass reads the code memory two entries a cycle, from the word of
entry ``base`` to the word of the last entry that the row pass found. It
looks up the hard decision of each column in the flops, adds it to the row
parity and checks the parity at each ``last``. The pass ends four cycles
after its last read, and the engine either stops or starts the next
iteration in the following cycle.

Code memory host port
~~~~~~~~~~~~~~~~~~~~~

A host access is taken only in a cycle in which neither LDPC engine reads
from the code memory. The binary engine leaves the memory free during the
load, the write passes and the output. A read reads the word in the cycle of
the take. A write reads the word in the same way and writes it with the new
entry merged in the next cycle, in which the engine that wants to read
waits. The response follows two cycles after the take, for a read with the
entry and for a write with the entry as it was before the write.

An access that arrives during a binary syndrome pass waits for its end,
about ``E/2`` cycles. The tests measured at most 1,924 cycles with the
(1200, 600) code, and a list of 8,192 entries would hold an access for some
4,100 cycles. During a GF(64) decode an access waits in the same way while
the GF(64) engine reads. Its longest run of reads is the syndrome pass over
a list of at most 512 entries, two entries a cycle, so an access waits for
some 260 cycles at most.

Reset
~~~~~

A reset ends the decode and the host access in flight, and neither is
answered. The code memory keeps its entries. Neither the engine's
``start_ready`` nor the code memory's ``code_req_ready`` is asserted while
``rst_n`` is low, and both are asserted in the first cycle after it.

Throughput
~~~~~~~~~~

An iteration over ``E`` entries and ``m`` rows takes about
``2E + 5m + E/2 + 30`` cycles. The load takes ``n`` cycles and the output
``k``.

.. list-table::
   :header-rows: 1

   * - Codeword
     - Iterations
     - Cycles
     - Time at 409.2 MHz
   * - (1200, 600), 3,835 entries
     - 20
     - 254,190
     - 621 µs
   * - (548, 274), 1,741 entries
     - 20
     - 116,098
     - 284 µs

The figures are those of the ``dec_ldpc_standard`` test, with host accesses
during the decode.
