Ring buffer microarchitecture
-----------------------------

Storage
~~~~~~~

Four ``rb_ram_sp`` instances of 256 x 256 bits, each one fakeram7_256x256
macro: L1 even and odd ring words, E5 even and odd ring words. The macro
index of an access is ``{band, r[0]}`` and its address ``r[8:1]``. The macro
enables are held low during reset.

Writer
~~~~~~

``rb_ring_writer`` takes one group per band per cycle. It has three
assembly slots of 256 bits (L1, E5 or E5L, E5U), each with a 2-bit group
index, and one write register per band. The fourth group of a word moves the
slot into the band's write register, which writes its macro in the next cycle
unconditionally. Words of one band are at least four groups apart, so the
write register is always free when a word completes. The sink ``ready`` is
``rst_n``, because a write never waits. Per stream it keeps
``W`` and the lower bound ``W - D`` as two 37-bit counters, both incremented
at the write (the lower bound only once ``W`` has reached ``D``), so no
subtraction is needed in the read path. A restart clears both.

Read path
~~~~~~~~~

================  ==============================================================
Stage             Work
================  ==============================================================
queue             ``rb_ring_port``: two-entry request queue per port with the
                  macro index and address decoded on entry; ``req_ready`` is a
                  register
access            ``rb_ring_arb`` per macro: write blocks, round robin over the
                  lane heads, snapshot last; the granted head is popped and the
                  macro read is issued
judge             macro data arrives; two 37-bit compares against ``W`` and the
                  lower bound of the stream, and the ``W >= 32`` test; per port
                  one-hot selection among the four macros, masking, response
                  register
================  ==============================================================

A response leaves three cycles after its request is taken when no other port
or write competes. Each stage holds at most one 37-bit compare, which is
shorter than a 32-bit add because it needs no sum. The overrun count is a
population count registered in one stage and added in the next.

Budgets
~~~~~~~

With eight lanes the read demand is 0.30 words a cycle on the L1 ring and
0.40 on the E5 ring against two macro accesses a cycle per ring, and the
writes take one access per 160 cycles. A lane port needs 32 words per 256
cycle pass, one word in eight cycles, and its queue sustains one request a
cycle.
