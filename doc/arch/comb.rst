Combiner microarchitecture
--------------------------

``rb_comb`` is a round-robin lane arbiter in front of a four-entry slot ring,
a lobe rotation front end (``rb_comb_split``) and a fixed-latency detector
pipeline (``rb_comb_calc``). A dump is copied whole into the slot at the
write pointer in the cycle it is taken. The front end reads the slot's sums
back, rotates the lobes of split-lobe dumps and hands the operands to the
detector pipeline 27 cycles after the take. Single-lobe dumps take the same
path, with their raw lobe 0 sums read from the slot at the pipeline's input,
so every dump has the same latency. The pipeline never stalls. Its results
are written into the slot 34 cycles later, and the slot at the read pointer
is then offered as an eight-beat record and as a discriminator set at the
same time. The slot is released when both have been accepted.

Lobe rotation front end
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle after the take
     - Work
   * - 1
     - slot read, one's complement OR of the 16 rotated operands, block
       shift; ``sc_offset`` times ``lobe_ratio`` as two 16 x 16 products
   * - 2
     - scaled 15-bit operands, subcarrier angle from the partial products
   * - 3
     - rotation angles of both lobes, operands held for the feed
   * - 4 to 7
     - early, prompt, late and data prompt fed into one rotation CORDIC per
       lobe, one tap per cycle
   * - 5 to 25
     - pre-rotation, 16 iterations on 20-bit X and Y, gain products
   * - 22 to 25
     - rotated taps collected
   * - 26
     - lobe sum and difference of the prompt, lobe sum of the data prompt,
       each lobe's rotated data prompt held for its own symbol value
   * - 27
     - operands shifted back to the scale of the sums, detector pipeline
       input

From cycle 26 on, only one part of the data prompt is carried: the in-phase
part, or the quadrature part when ``sym.quad`` is set. The bit is read from
the slot in cycle 25 and registered, so the select in front of the lobe sum
is driven by a flop. A single-lobe dump takes its part from the raw slot sum
at the detector pipeline's input.

The two rotation pipelines are time-shared over four taps, so the combiner
takes a dump at most every four cycles. The very-early and very-late taps
are not rotated, because the side-peak measurement combines them in power.

Detector pipeline
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - operands registered
   * - 1
     - E - L differences of both lobes, formed for every dump; symbol values
   * - 2
     - five operand groups (code, prompt, lobe prompt, subcarrier, side
       peak), one's complement OR and leading-one search, block shifts
   * - 3
     - scaled 16-bit operands
   * - 4
     - 28 16 x 16 products, CORDIC pre-rotations
   * - 5 to 6
     - pair sums, numerators and denominators
   * - 7 to 24
     - four restoring dividers (code, phase lock, subcarrier, side peak),
       15 quotient bits each
   * - 5 to 21
     - three vectoring CORDICs (coherent prompt and the two lobe prompts)
   * - 6 to 7
     - dump power at the fixed scale and its limit
   * - 20 to 21
     - per-channel state read, squared dump power from 11-bit halves
   * - 22 to 33
     - carrier and frequency discriminators, lock filter, C/N0 block sums,
       squared block sum, ``D`` and ``R``, three logarithms, Gaussian
       logarithm, decibel product and limits, code lock
   * - 34
     - state write and slot result

The code, subcarrier and side-peak groups with their three dividers form
``rb_comb_ratio``, and the C/N0 estimate from the block sums to the code lock
forms ``rb_comb_cn0``, with one ``rb_comb_log`` per logarithm.
``rb_comb_calc`` keeps the operands, the prompt groups, the dump power, the
phase lock divider, the CORDICs and the per-channel state.

The short blocks that decide the loss of code lock share the estimate
pipeline. A dump closes at most one block, long or short, so a multiplexer in
front of the pipeline picks the sums and the length. The estimate works on
64-bit values (``T``, ``D`` and ``R`` of a block of up
to 1,024 dumps of 22-bit powers). The square of the 32-bit block sum is
formed from three 16 x 16 products and added in the next stage, and each
logarithm takes three stages (leading one and normalization, table and
interpolation product, sum), so no stage holds more than one 66-bit
carry-propagate add.

Every stage holds at most one carry-propagate add of up to 35 bits or one
16 x 16 (at most 20 x 17) multiply, except stage 6, whose four-term sums of
the code, side-peak and phase lock groups are one carry-save level in front
of a single carry-propagate add. The divider iterations compare 36-bit values
alone in their stage. The E - L subtract has no select in front of it,
because synthesis of the full build turned a select by the discriminator type
into the carry-in of a ripple-carry subtract. The symbol values are written
into the slot from stage 1, because they need no per-channel state.

Storage
~~~~~~~

The per-channel detector state (264 bits) is an ``rb_ram_sp`` of 128 words
of 320 bits, five 128x64 macros. A reset flop per channel marks state written
since the last clear, so the RAM contents after power-up are never used. The
read at stage 20 and the write at stage 34 share the single port. A dump is
therefore not taken 14 cycles after another, which would put its read on top
of that dump's write. Same-channel hazards cannot arise, because a channel's
next dump comes only after its update has been written, hundreds of cycles
after the write.

The slot ring holds four dumps of 1,402 bits with their results in flops. The
slots are declared as a packed array, because synthesis would take an
unpacked array of 5,608 bits for a memory and refuse it without a macro.

Throughput
~~~~~~~~~~

Records leave at one beat per cycle, so the combiner passes one dump per
eight cycles. The loop unit, which answers one dump per 20 cycles, sets the
sustained rate. In ``combloop_burst`` a burst of eight dumps, one per lane,
was answered within 224 cycles against the bound of 227 cycles.
