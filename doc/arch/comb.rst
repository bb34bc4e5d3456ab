Combiner microarchitecture
--------------------------

``rb_comb`` is a round-robin lane arbiter in front of a four-entry slot ring
and a fixed-latency detector pipeline (``rb_comb_calc``). A dump is copied
whole into the slot at the write pointer in the cycle it is taken, and its
lobe 0 early, prompt and late sums enter the pipeline with the slot index.
The pipeline never stalls. Its results are written into the slot 34 cycles
later, and the slot at the read pointer is then offered as an eight-beat
record and as a discriminator set at the same time. The slot is released
when both have been accepted.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - sums registered
   * - 1
     - E - L differences, formed for every dump
   * - 2
     - code operand group (the differences for the dot product), one's
       complement OR and leading-one search, block shifts
   * - 3
     - scaled 16-bit operands
   * - 4
     - six 16 x 16 products, CORDIC pre-rotation
   * - 5 to 6
     - pair sums, numerators and denominators
   * - 7 to 24
     - two restoring dividers (code and phase lock), 15 quotient bits each
   * - 5 to 21
     - 16 CORDIC iterations on 20-bit X and Y, gain product
   * - 20
     - per-channel state read
   * - 22 to 32
     - envelope, carrier discriminators, mean and variance filters,
       logarithms, C/N0 product and limits, lock filter
   * - 33
     - state write and slot result

Every stage holds at most one carry-propagate add of up to 35 bits or one
16 x 16 (at most 20 x 16) multiply. The divider iterations compare 36-bit
values alone in their stage. The E - L subtract has no select in front of
it, because synthesis of the full build turned a select by the discriminator
type into the carry-in of a ripple-carry subtract.

Storage
~~~~~~~

The per-channel detector state (111 bits) is an ``rb_ram_sp`` of 128 words of
128 bits, two 128x64 macros. A reset flop per channel marks state written
since the last clear, so the RAM contents after power-up are never used. The
read at stage 20 and the write at stage 33 share the single port, so a dump
is not taken in the cycle that would put its read on top of an older dump's
write. Same-channel hazards cannot arise, because a channel's next dump comes
only after its update has been written, hundreds of cycles after the write.

The slot ring holds four dumps of 1,326 bits with their results in flops. The
slots are declared as a packed array, because synthesis would take an
unpacked array of 5,304 bits for a memory and refuse it without a macro.

Throughput
~~~~~~~~~~

Records leave at one beat per cycle, so the combiner passes one dump per
eight cycles and takes a burst of four dumps back to back. The loop unit,
which answers one dump per 20 cycles, sets the sustained rate. The testbench
measured 400 dumps from eight lanes in 8,036 cycles and at most 195 cycles
from a dump being offered to its update in a burst of eight.
