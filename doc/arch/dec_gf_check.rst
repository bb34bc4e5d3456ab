GF(64) check-node unit microarchitecture
----------------------------------------

``rb_dec_gf_check`` applies the min-max rule of step 3 of the GF(64) LDPC
decoder (interface specification, decoder section, "GF(64) LDPC") to one
row at a time. It takes the row's ``U`` vectors in list order and gives its
``V`` vectors in the same order. The rule is computed by the
forward-backward scheme on two convolution units (``rb_dec_gf_conv``), each
of which forms one min-max convolution of two vectors in 64 steps.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``in_valid``
     - in
     - a ``U`` vector of the row, in list order; gaps are allowed
   * - ``in_vector``
     - in
     - ``gf_vector_t``, element ``y`` (binary form) holds ``U(e, y)``
   * - ``in_last``
     - in
     - with the row's last vector
   * - ``out_valid``
     - out
     - a ``V`` vector, one an entry in list order, in consecutive cycles
   * - ``out_vector``
     - out
     - ``gf_vector_t``, element ``y`` holds ``V(e, y)``
   * - ``out_last``
     - out
     - with the row's last output

The inputs are registered before any use. The first vector of a row may be
given in the cycle after ``out_last`` of the row before, and not earlier. A row has at most 8 entries, and the
eighth vector ends the row whether or not ``in_last`` is set. A synchronous
reset drops the row in progress, and a row may start in the first cycle
after reset.

Convolution unit
~~~~~~~~~~~~~~~~

A unit computes ``Z(c) = min over a of max(X(a), Y(a xor c))`` for all 64
values of ``c`` at once, with one lane per ``c``. It walks ``a`` in Gray
order, so that consecutive values differ in one bit ``b``. The Y register
holds ``Y(a xor c)`` in lane ``c``, and the step from one ``a`` to the next
exchanges lanes ``c`` and ``c xor 2^b``, a fixed six-way choice in each
lane. The X register holds the whole X vector, and one element ``X(a)`` is
selected a step and broadcast to all lanes.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - step
     - ``X(a)`` of the next ``a`` selected from the X register; Y register
       exchanged along the bit that changes
   * - pair
     - ``max(X(a), Y(a xor c))`` registered in each lane
   * - minimum
     - running minimum of each lane, taken as is in the first step

A walk of 64 steps gives its result in the minimum registers in the 66th
cycle after the start, when ``done`` pulses. The X register is free once the
last element has been selected and the Y register once the last step has
been taken, so the operands of the next walk can be loaded while the last
steps run and a new walk can start in the cycle of ``done``. The Y register
can also be loaded from the unit's own minimum registers, which carries a
chain from one walk to the next without a memory access. The result stays
in the minimum registers for two cycles after ``done`` when a new walk
starts at once, and indefinitely otherwise.

Every stage holds one 6-bit compare and select per lane. The selection of
``X(a)`` is a 64-to-1 multiplexer on six bits, addressed by the Gray code of
the next step, and the exchange bit of each step is decoded one step early.

Schedule
~~~~~~~~

For a row of ``d`` entries the unit forms the forward products
``F(0) = U(0)`` and ``F(k) = F(k-1) * U(k)``, the backward products
``B(d-1) = U(d-1)`` and ``B(m) = B(m+1) * U(m)``, where ``*`` is the
min-max convolution, and then ``V(0) = B(1)``, ``V(d-1) = F(d-2)`` and
``V(i) = F(i-1) * B(i+1)`` for ``0 < i < d-1``. The work is split into
passes of 66 cycles in which both units run together.

.. list-table::
   :header-rows: 1

   * - Pass
     - Forward unit
     - Backward unit
   * - chain pass ``k``, from 1 to ``d - 2``
     - ``F(k) = F(k-1) * U(k)``
     - ``B(d-1-k) = B(d-k) * U(d-1-k)``
   * - combination pass ``q``, from 0
     - ``V(2q+1)``
     - ``V(2q+2)``, if ``2q + 2 < d - 1``

A row of ``d`` entries from 3 to 8 thus takes ``d - 2`` chain passes and
``(d - 1) / 2`` combination passes, rounded down. The first chain pass
starts as the last vector leaves the input register, with operands loaded
into the units as the vectors arrive: ``U(0)`` and ``U(1)`` in the forward
unit, and every vector of the row in the backward unit's X register, which
leaves ``U(d-2)`` there when ``U(d-1)`` goes to its Y register. Later chain
passes take Y from the unit's own result and read only X.

The operands of the next pass are read one a cycle in the fifth to second
last cycles of a pass and loaded in the cycle after each read. Each read is
requested a cycle ahead, so that the bank addresses come from registers. The
forward unit writes its result in the last cycle of the pass and the
backward unit in the cycle after, so the banks see at most one access a
cycle. After the last pass the ``V`` vectors are read from the output bank
in list order, one a cycle, and ``out_vector`` is the read data of that
bank.

Rows of one and two entries need no convolution. Their outputs are the
input vectors in reverse order: a two-entry row gives ``U(1)`` and then
``U(0)``, and a one-entry row gives its own vector back, which is a value
the specification leaves free. To serve them, the output bank also takes
every input vector at its position. In longer rows the results overwrite
all of these before the outputs are read.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Contents
   * - input bank
     - 8 x 384 flops
     - ``U(i)`` at address ``i``
   * - output bank
     - 8 x 384 flops
     - ``U(i)`` at ``i`` as it arrives, then ``F(k)`` at ``k + 1`` until
       ``V(k + 1)`` replaces it, ``V(0)`` and ``V(d - 1)`` from the last
       chain pass, and ``V(i)`` at ``i``
   * - backward bank
     - 8 x 384 flops
     - ``B(m)`` at ``m``, for ``m`` from 2 to ``d - 2``
   * - convolution units
     - 2 x 4 x 384 flops
     - X, Y, pair and minimum registers

The banks are single-port ``rb_ram_sp`` instances of 3,072 bits, which the
wrapper builds from flops. A ``V(i)`` is written over ``F(i-1)`` only after
the combination pass that reads ``F(i-1)`` has loaded it.

Latency
~~~~~~~

The latency is counted from the cycle of ``in_last`` to the cycle of
``out_last``. It is ``66 p + d + 3`` cycles for a row of ``d`` entries that
takes ``p`` passes.

.. list-table::
   :header-rows: 1

   * - Entries
     - Passes
     - Cycles
   * - 1
     - 0
     - 4
   * - 2
     - 0
     - 5
   * - 3
     - 2
     - 138
   * - 4
     - 3
     - 205
   * - 5
     - 5
     - 338
   * - 6
     - 6
     - 405
   * - 7
     - 8
     - 538
   * - 8
     - 9
     - 605

The unit testbench measures these figures on every row it checks.

Implementation
~~~~~~~~~~~~~~

The unit was synthesized alone at the ASAP7 slow corner with the layout
constraints of the units. The banks are built from flops, as the wrapper
does for memories of at most 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 43,714
   * - registers
     - 13,948
   * - cell area
     - 6,651 square microns
   * - setup slack at 409.2 MHz, layout estimate
     - 87 ps

The latest paths are the fan-out trees of the bank write enables and of the
exchange selects, each of which drives 384 bits. It has not been placed and
routed alone.

Checks
~~~~~~

Bound checkers assert the row handshake (no vector from the row's end up to
and including ``out_last``, and ``in_last`` with the eighth vector), one
output an entry in consecutive cycles, ``out_last`` within 610 cycles of the
row's end in the input register, the alignment of each unit's ``done`` with the pass schedule, at
most one access a bank and cycle, and, in each convolution unit, that
operands are loaded and walks started only when the running walk no longer
needs them.
