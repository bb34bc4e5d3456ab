Code generation microarchitecture
---------------------------------

Storage
~~~~~~~

==================  =========================  ==================================
Memory              Instances                  Contents
==================  =========================  ==================================
code RAM            16 x ``rb_ram_sp`` 256 x   word ``w`` in bank ``w[3:0]`` at row
                    256, one fakeram7_256x256  ``w[11:4]``
                    each
slot descriptors    ``rb_ram_sp`` 64 x 256,    ``code_slot_t`` in bits 140:0
                    one fakeram7_64x256
secondary memory    ``rb_ram_sp`` 768 x 256    word ``8c + w``; the depth is
                    (three fakeram7_256x256)   ``8 * CHANNELS`` rounded up to whole
                    in the full build, 64 x    256-word macros, or 64 words when
                    256 in the layout build    that is enough
==================  =========================  ==================================

Holding the 64 descriptors in flops would take 9,024 flops and a 64-way
141-bit multiplexer for each of the 18 codes being generated, so they sit in a
macro and each window reads its two descriptors once.

Every memory has its own ``rb_code_arb``: a round robin over the lane ports,
the acquisition port only when no lane port requests, and no grant at all in
a cycle in which the host write holds that memory. The arbiter outputs are
registered into the memory's enable, write enable and address, so a grant in
cycle ``g`` reads the macro in ``g + 1`` and the data is at the port in
``g + 2``. One 256-bit write data register, loaded from the host holding
register, feeds every memory.

Ports
~~~~~

``rb_code_port`` holds one window. When a request is taken it reads the pilot
slot and then the data slot, and in parallel forms the wrapped secondary
indices (one stage), the six secondary bit addresses (one stage) and issues
up to six one-bit reads. The secondary memory returns the addressed bit,
selected from the macro word by an offset that travels with the grant. Each
port has one code RAM request line shared by its pilot and data generators,
which alternate when both wait, and each port selects its returning word from
the 16 bank outputs by the bank number registered at the grant.

Both codes of a port have a RAM generator and an LFSR generator. The slot's
``source`` starts one of them when the descriptor arrives, and the port
emits a beat when both codes have one and the secondary chips are in.

RAM generator
~~~~~~~~~~~~~

``rb_code_ram_gen`` plans each beat as one part of up to 32 bits, or as two
parts when the beat crosses the code end, and queues the parts in a
two-entry queue. The plan keeps the next bit address and the chips left to
the code end, and forms the next values from precomputed ``base + 32``,
``base + 31``, ``length - 32`` and the code end address, so each stage has one
20-bit add. The cache holds the current 256-bit word and the top 31 bits of
the word before it. A part that ends in the next word fetches it and shifts
the current word into the tail, and a part anywhere else fetches its own
word. A contiguous window therefore reads each word once, and a wrap costs
one or two more reads. The extract stage shifts the 287-bit window by a
9-bit offset, and the merge stage masks the part and shifts it to its place
in the beat.

LFSR generator
~~~~~~~~~~~~~~

``rb_code_lfsr_gen`` steps both registers eight chips a cycle. The chain is
eight steps of a 14-input parity and a two-way multiplexer, which meets the
core clock in the full-build synthesis (``make synth``). Should it miss timing
after layout, four chips a cycle would still deliver a 9-beat window in 72
cycles. The restarts within a group of
eight come from two down counters registered at the group start, the chips to
the code end and the steps to the next restart of register A, compared with
the chip position. Short cycles under eight chips are handled by a periodic
term that looks back ``short_len_a`` positions, so any non-zero short length
works. The step count of register A at the start chip is ``start mod
short_len_a`` from ``rb_code_rem``, a restoring remainder of one 15-bit
subtract a cycle for 14 cycles. The capture state is taken from the group
that holds the capture position.

Budgets
~~~~~~~

A contiguous 9-beat window reads at most three words per RAM code and two
more at a wrap, and it takes 36 cycles per LFSR code. Nine ports with two RAM
codes each need at most 90 word reads per 256-cycle pass, spread over 16
banks with 4,096 bank cycles.

The worst case for a lane port follows from the arbitration. Each read waits
for at most one grant to every other lane port and a host write every second
cycle, 16 cycles in the full build. The two slot reads end by cycle 34 after
the request and the six secondary reads by cycle 101. An LFSR window then
needs about 55 more cycles. A RAM window needs at most ten fetches through the
port's single request line, at most 16 cycles apart, which ends the last beat
by about cycle 210. Measured latencies are given in the interface section.
