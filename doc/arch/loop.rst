Loop unit microarchitecture
---------------------------

``rb_loop`` handles one request at a time with a 19-step schedule around one
shared 17 x 17 signed multiplier, which serves the unsigned halves of
32-bit operands and the signed gain products. The multiplier has an operand
register and a product register, and gain products pass a third register that
applies the gain shift, so a product issued at step ``n`` is used at step
``n + 3``.

Schedule
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 0
     - request taken, state RAM read
   * - 1
     - state captured; issue ``pll_k3``; a start initialization writes the
       state and pulses the combiner clear here
   * - 2
     - null decision; issue ``fll_k2``
   * - 3 to 6
     - issue ``pll_k2``, ``fll_k1``, ``pll_k1``, ``dll_k1``
   * - 4 to 6
     - frequency-rate integrator, saturated at 6
   * - 6 to 9
     - frequency integrator, saturated at 9
   * - 9 to 10
     - carrier rate sum and its 32-bit limit
   * - 10 to 11
     - nominal code rate plus the DLL term
   * - 11 to 14
     - issue the four partial products of the carrier aiding
   * - 13 to 16
     - aiding cross sums
   * - 16 to 17
     - upper aiding product added to the code rate sum
   * - 17 to 18
     - aiding cross term added, code rate limits, state write, update
       registered

Split sums
~~~~~~~~~~

The integrators are 48 bits with 50-bit sums, and every sum wider than 32 bits
is split at bit 25. The low 25 bits and their carry are registered in one
step, and the high 25 bits are added with that carry in the next. A chain of
dependent sums still advances one step per add, because each low half needs
only the previous low half. The 48-bit saturation needs the whole sum and is
decided from its top three bits after the high half.

The carrier sum ``w' + g(pll_k1, e_p)`` would lose a step waiting for the
saturation of ``w'``. Step 9 therefore forms its low half both for the
unsaturated ``w'`` and for the positive limit (for the negative limit the low
half is the term itself), and step 10 adds the three high halves and selects
one by the saturation of ``w'``. The aiding cross sums are 34 bits and stay
whole. No step holds an add of more than 34 bits, and the latencies are those
of the unsplit schedule.

Storage
~~~~~~~

Loop state (98 bits: two integrators and the generation) is an
``rb_ram_sp`` of 128 words of 128 bits. A reset flop per channel records a
start initialization since reset, so a dump of a channel without one gets a
null update and the RAM contents after power-up are never used.

Throughput
~~~~~~~~~~

A closed update takes 20 cycles including the take, a null update 4 and a
start initialization 3, so the unit answers the one dump per 32 cycles of the
full build with margin.
