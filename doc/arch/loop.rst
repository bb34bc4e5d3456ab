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
   * - 4 to 10
     - frequency-rate integrator, frequency integrator, carrier rate
   * - 11 to 14
     - issue the four partial products of the carrier aiding
   * - 13 to 17
     - aiding sum and code rate sum
   * - 18
     - limits, state write, update registered

The integrators are 48 bits with 50-bit sums. Each step holds one add of up
to 50 bits, which is wider than the 32-bit add of the timing rule and must be
checked in synthesis. The aiding product is built from 16-bit halves with
adds of 34 bits.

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
