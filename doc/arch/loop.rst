Loop unit microarchitecture
---------------------------

``rb_loop`` handles one request at a time with an 18-step schedule around one
shared 17 x 17 signed multiplier, which serves the unsigned halves of
32-bit operands and the signed gain products. The multiplier has an operand
register and a product register, and gain products pass a third register that
applies the gain shift, so a product issued at step ``n`` is used at step
``n + 3``. The rounding of a gain term is added inside the multiplier as a
single bit at ``2^(s - 13)``, so the shift register that follows drops only
whole units. The ``pll_k1`` product also carries ``2^(s + 3)``, which the
shift turns into the half unit that rounds ``res``, and its mantissa is
forced to zero when the PLL term is off, so the half unit is added in every
mode. The half unit of the aiding term enters with the low partial product
at step 13. A closed update takes 20 cycles including the take and the
update handshake, so the unit answers the one dump per 32 cycles of the full
build with margin, and the eight dumps of a burst from every lane within one
job. A second request in flight would need a second state read port and
forwarding between requests of one channel, and buys nothing at this rate.

The unit is split into three modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``rb_loop``
     - request take and sequencing, loop state RAM, start initialization,
       null decision, update register and interrupt events
   * - ``rb_loop_calc``
     - the closed-update datapath: mode decision, aiding monitor, loop
       filters, code rate, SDLL, side-peak check and mode counters
   * - ``rb_loop_regs``
     - register port, global registers, aiding control flops, aiding rate
       RAM and event counters

Schedule
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 0
     - request taken, state RAM and aiding RAM read, registers sampled
   * - 1
     - state and aiding rate captured; issue ``pll_k3``; a start
       initialization writes the state and pulses the combiner clear here
   * - 2
     - null decision; mode decision; aiding differences, integrator shift
       and code filter difference; issue ``fll_k2``
   * - 3
     - aiding jump, path enables, filtered code discriminator, clamps of
       the aiding rate at the carrier limits; low half of the shifted
       frequency integrator; issue ``pll_k2``
   * - 4 to 6
     - frequency-rate integrator, saturated at 6; shifted frequency
       integrator settled at 4; issue ``fll_k1``, ``pll_k1``, the DLL gain
   * - 5
     - settling, frequency-lock and coast-limit decisions
   * - 6 to 9
     - frequency integrator, saturated at 9; issue ``sdll_k1`` at 7
   * - 8 to 10
     - carrier sum with and without the aiding rate, carrier rate at 10
   * - 10 to 11
     - nominal code rate plus the DLL term; SDLL sum
   * - 11 to 14
     - issue the four partial products of the carrier aiding of the code
   * - 12 to 16
     - SDLL saturation, quarter-period compares, half-period step, event
       counts and the return to code-only mode
   * - 12 to 17
     - aiding cross sums and code rate sum
   * - 17
     - next mode, counters and subcarrier offset registered
   * - 18
     - code rate limits, state write, update registered

Split sums
~~~~~~~~~~

The integrators are 48 bits with 50-bit sums, and every sum wider than 32 bits
is split at bit 25. The low 25 bits and their carry are registered in one
step, and the high 25 bits are added with that carry in the next. A chain of
dependent sums still advances one step per add, because each low half needs
only the previous low half. The 48-bit saturation needs the whole sum and is
decided from its top three bits after the high half. The integrator shift on
aiding switches (``w - A * 2^16`` or ``w + aid_prev * 2^16``) is one more
split sum that settles before the frequency integrator needs it.

The carrier sum ``w' + g(pll_k1, e_p)`` would lose a step waiting for the
saturation of ``w'``. Step 9 therefore forms its low half both for the
unsaturated ``w'`` and for the positive limit (for the negative limit the low
half is the term itself), and step 10 adds the three high halves and selects
one by the saturation of ``w'``. The aided carrier rate
``sat32(A + res)`` would cost another step after that. The same three sums
are formed a second time with ``A * 2^16`` added to the proportional term at
step 8, which is exact while ``w' + g(pll_k1, e_p)`` needs no clamp (the low
16 bits of ``A * 2^16`` are zero), and the clamped cases take
``sat32(A + 2^31 - 1)`` or ``sat32(A - 2^31)``, formed at step 3. No step
holds an add of more than 34 bits.

Storage
~~~~~~~

Loop state (179 bits: two integrators, generation, mode, aiding flag and last
aiding rate, code filter, mode counter and side-peak counts) is an
``rb_ram_sp`` of 128 words of 256 bits. A reset flop per channel records a
start initialization since reset, so a dump of a channel without one gets a
null update and the RAM contents after power-up are never used. The aiding
rates are an ``rb_ram_sp`` of 256 words of 32 bits, one macro, of which the
lower 128 words are used. The aiding valid and monitor bits and a
written-since-reset bit per channel are flops, so AID_RATE reads 0 before its
first write without a RAM reset.

Register port
~~~~~~~~~~~~~

The register port takes an access in any cycle in which the loop does not
take a discriminator set, since a take reads the aiding RAM and both RAMs
have one port. A LOOP_STATUS read also waits for a cycle in which the state
RAM is idle, and every request leaves such cycles between its take and its
write, so the wait is short. Reads and full-word writes are answered one
cycle after the take. A partial write of AID_RATE reads the word, merges the
strobed bytes in the next cycle and writes it back, and no set is taken in
that cycle. The global registers and the channel's aiding registers are
sampled when the set is taken, so an update never sees a write that lands
while it runs.
