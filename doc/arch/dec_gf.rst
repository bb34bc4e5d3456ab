GF(64) LDPC engine microarchitecture
------------------------------------

``rb_dec_gf`` decodes one GF(64) codeword at a time with the layered
min-max rule of the interface specification (decoder section, "GF(64)
LDPC"). A start latches the code slot and the buffer offset of soft value 0.
The engine then loads the channel costs ``L(j)`` into the posterior memory,
one column a cycle, and runs iterations. An iteration is a row pass over rows
0 to ``m - 1`` and a syndrome pass over the whole list. After the last
iteration the engine gives bits 0 to ``6k - 1`` on the bit port, one a cycle
in order, and pulses ``done_valid`` in the cycle after the last bit. The
min-max combination of step 3 is made by the check-node unit
``rb_dec_gf_check``, which has a page of its own, and everything around it
is described here.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``rb_dec_gf``
     - sequencing, entry fetch, memories, hard decisions, output
   * - ``rb_dec_gf_load``
     - job buffer reads and channel costs
   * - ``rb_dec_gf_row``
     - steps 1, 2 and 4 of a row around the check-node unit
   * - ``rb_dec_gf_normalize``
     - minimum of a vector and ``min(X - x, 63)``, used in steps 1 and 4
   * - ``rb_dec_gf_permute``
     - product of a vector's elements by a coefficient, or by its inverse
   * - ``rb_dec_gf_syndrome``
     - syndrome of the hard decisions

Memories
~~~~~~~~

Every cost vector is kept as 64 values of six bits, each in an 8-bit slot,
because no macro shape tiles a 384-bit word.

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Contents
   * - code memory
     - in the decoder top, shared with the binary engine
     - entries ``2w`` (bits 17:0) and ``2w + 1`` (bits 35:18) in word ``w``
   * - posterior memory
     - 256 x 512, two 256x256 macros
     - ``P(j, x)`` in bits ``8x+5:8x`` of word ``j``
   * - message memory
     - 512 x 512, four 256x256 macros
     - ``R(e, x)`` in bits ``8x+5:8x`` of word ``(e - base) mod 512``
   * - hard decisions
     - 200 x 6 flops
     - ``d(j)``, written with every posterior
   * - row buffer
     - 8 x 384 flops
     - ``Q(e)`` of each entry of the current row
   * - row settings
     - 8 x 23 flops
     - column, log of the coefficient and message word of each entry

The message memory is never cleared. The read pass takes every message of
the first iteration as zero, whatever the memory holds.

Load
~~~~

The load reads the job buffer from the word that holds soft value 0 and
keeps the values in a window of sixteen. A column takes the six lowest
values of the window whenever at least six are held, and a word is read
whenever at most fourteen will be held after the cycle, which leaves room
for the word one cycle later because a column leaves at the same time.
After the first two reads this gives one column a cycle at any offset.

The cost vector is formed in two registered stages. The first sums the
magnitudes of the values whose hard decision differs from each of the eight
patterns of the top three bits, and likewise for the low three bits. The
second adds the two halves, ``L(j, x) = high(x >> 3) + low(x mod 8)``. The
hard decision ``d(j)`` is the six sign bits, the first value giving bit 5.

The load writes all 256 posterior words. Columns ``n`` to 255 get a zero
vector and ``d(j) = 0``, so a faulty list that names such a column reads
defined values in every iteration. The load takes about 262 cycles whatever
``n``.

Row pass
~~~~~~~~

The read pass fetches one entry a cycle from the row's first entry. It does
not know the row's length in advance, so it runs on until the decode stage
sees ``last``, and the entry fetched past it is dropped. A row that reaches
eight entries ends there even without ``last``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - fetch
     - code memory word of the entry read
   * - decode
     - entry chosen from the word, column, log of the coefficient and
       ``last`` registered
   * - read
     - posterior word of the column and message word of the entry read
   * - extrinsic
     - ``P(x) + 63 - R(x)`` registered, with ``R`` taken as zero in the first
       iteration; row settings written
   * - group minimum
     - minimum of each group of eight registered
   * - minimum
     - ``t`` registered
   * - clamp
     - ``Q(x)`` registered and written to the row buffer
   * - rotate
     - low three bits of the rotation registered
   * - rotate
     - high three bits registered, ``U`` given to the check-node unit

The offset of 63 keeps ``T`` unsigned and drops out when ``t`` is
subtracted. The check-node unit answers with the row's ``V`` vectors in list
order in consecutive cycles, and the write pass follows them without a stall.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - rotate
     - low three bits of the inverse rotation registered
   * - rotate
     - high three bits registered, giving ``R``
   * - sum
     - ``R`` written to the message memory; ``S = Q + R`` registered, with
       ``Q`` read from the row buffer
   * - group minimum
     - minimum of each group of eight registered
   * - minimum
     - ``s`` registered
   * - clamp
     - ``P(x) = min(S(x) - s, 63)`` registered
   * - write
     - ``P`` written to the posterior memory, and the smallest ``x`` with
       ``P(x) = 0`` to the hard decisions

The next row's fetch starts in the cycle of the row's last posterior write,
so its first posterior read falls three cycles later. A column shared by two
consecutive rows is therefore always read with its new value, and no bypass
is needed. A row of ``d`` entries takes ``d + 15 + C(d)`` cycles, where
``C(d)`` is the latency of the check-node unit (204 cycles for four
entries), which gives 223 cycles for a row of four.

Coefficient permutation
~~~~~~~~~~~~~~~~~~~~~~~

In log order, with element 0 apart and ``a^k`` at position ``k``, the
product of every element by ``c = a^l`` is a rotation of the 63 non-zero
positions by ``l``. ``rb_dec_gf_permute`` changes a vector from binary to
log order, rotates it and changes it back, and both changes of order are
fixed wiring. The rotation is made in six stages of fixed rotations by 1, 2,
4, 8, 16 and 32 positions (modulo 63), each selected by one bit of ``l``,
three stages to a register. Element 0 bypasses the rotation. Step 2 rotates
forward by ``l`` and step 4 backward. The order tables and the table of
``l`` for each coefficient are built from ``gf_mul`` by functions at
elaboration, and ``l`` is looked up in the decode stage.

Syndrome pass
~~~~~~~~~~~~~

The syndrome pass reads the code memory two entries a cycle, from the word
of entry ``base`` to the word of the last entry that the row pass found. It
counts the entries of each row and ends a row at ``last`` or at its eighth
entry, so that its rows are those of the row pass. For each entry it looks
up ``d(j)`` in the flops, forms the product with the coefficient by
``gf_mul`` and adds it to the row sum, and a non-zero sum at the end of a
row marks the syndrome non-zero. The pass ends four cycles after its last
read, and the engine either stops or starts the next iteration in the
following cycle.

Code memory port
~~~~~~~~~~~~~~~~

The entry fetch and the syndrome pass assert ``code_want`` only in cycles in
which they read, and ``code_read`` always equals it. In a cycle with
``code_stall`` (a host write merging its entry) neither is asserted, and the
read is made in the next cycle. A host access is therefore granted during
the load, while the check-node unit works, during the write passes and
during the output. An access that arrives during a syndrome pass waits for
its end, about ``E/2`` cycles for ``E`` entries. The tests measured at most
253 cycles with a list of 504 entries.

Faulty lists
~~~~~~~~~~~~

The engine ends for any list contents and any code slot. Rows are cut at
eight entries, the sizes are clipped to the specification's limits (a slot
with 0 rows runs one, and one with no information symbols gives no bits),
and a column is taken modulo 256. A column from 200
to 255 reads a hard decision of 0 in the syndrome pass. A coefficient of 0
rotates by 0, as a coefficient of 1 does. The results of such a list are
unspecified.

Checks
~~~~~~

Bound checkers assert the start and done handshake, every bit once and in
order before the done, ``code_read`` equal to ``code_want`` and low with
``code_stall``, at most one access a cycle on each memory, one row at a time
with no posterior access outside it, rows cut at eight entries, room in the
load window for every word read, and, toward the check-node unit, one row at
a time with one answer for each vector.

Reset
~~~~~

A reset ends the decode, and it is not answered. The memories keep their
contents. ``start_ready`` is low while ``rst_n`` is low and high in the
first cycle after it.

Throughput
~~~~~~~~~~

An iteration over ``m`` rows and ``E`` entries takes the sum of
``d + 15 + C(d)`` over the rows plus ``E/2 + 5`` cycles for the syndrome
pass and the decision. The load takes about 262 cycles and the output ``6k + 2``.

.. list-table::
   :header-rows: 1

   * - Codeword
     - Iterations
     - Cycles
     - Time at 409.2 MHz
     - Test
   * - (200, 100), 400 entries
     - 20
     - 451,067
     - 1.10 ms
     - ``dec_gf_reset_load``
   * - (88, 44), 176 entries
     - 20
     - 198,674
     - 486 µs
     - ``dec_gf_standard``
   * - (96, 48), 192 entries
     - 20
     - 216,727
     - 530 µs
     - ``dec_gf_standard``

The figures are from start to done of codewords that ended at the limit,
with host accesses to the code memory during the decode. The slowest case
in the tests is a code of 200 columns and 72 rows with 504 entries, in rows
of up to eight, at 31 iterations: 1,256,798 cycles (``dec_gf_limits``).
