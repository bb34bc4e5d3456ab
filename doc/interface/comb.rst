Combiner
--------

The combiner (``rb_comb``) collects the dumps of all lanes, forms the
discriminators and detectors of each dump, writes one dump record per dump to
the dump ring and passes the discriminators to the loop unit. A single-lobe
channel (``split`` = 0 in the dump) is processed from its lobe 0 sums. A
split-lobe dump is recorded with its raw lobe sums and reaches the loop as a
null discriminator set, so the loop answers it with a null update.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - core clock and its synchronous reset
   * - ``dump[LANES]``
     - in
     - one dump port (``rb_dump_if``) per lane
   * - ``disc``
     - out
     - discriminators to the loop (``rb_disc_if``); the loop drives the
       per-channel clear on the same interface
   * - ``record``
     - out
     - dump records to the host DMA (``rb_record_if``), ring ``RING_DUMP``

Collection and order
~~~~~~~~~~~~~~~~~~~~

Lanes are served round robin. After a dump is taken from lane ``j`` the
search for the next one starts at lane ``j + 1``, so a lane with a dump waits
behind at most ``LANES - 1`` others. Dumps are processed and leave the
combiner in the order in which they were taken, both as records and as
discriminator sets. The scheduler never dispatches a channel's next chunk
before the update answering its previous dump has been written, so at most one
dump of a channel is inside the combiner and the loop at any time, and the
records and updates of one channel leave in boundary order.

The combiner holds up to four dumps. It takes at most one dump per cycle and
sustains one dump per eight cycles, the length of a record, when the record
port and the loop are ready. A dump is not taken in a cycle in which its
per-channel state read would meet a state write, which delays it by one
cycle at most.

Notation
~~~~~~~~

Every quantity is an integer. ``x >> s`` is an arithmetic shift to the right,
which rounds toward minus infinity, and ``x << s`` a shift to the left.
``sat16(x)`` clamps to -32,768 to 32,767. The sums of a tap are ``I`` (bits
31:0 of the tap) and ``Q`` (bits 63:32). ``E``, ``L`` and ``P`` are lobe 0's
early, late and prompt sums, and ``k`` is the loop configuration field
``dump_ms_log2``. An angle is a 16-bit two's complement binary angle, unit
2^-16 cycle, so -32,768 is half a cycle.

Block scaling
~~~~~~~~~~~~~

Ratios are formed from 16-bit operands. A group of signed operands
``a_0 .. a_n`` is scaled by ``sh = max(0, m - 14)``, where ``m`` is the index
of the highest set bit of the OR over the group of ``a_j xor (a_j >> 63)``
(the one's complement magnitude), and ``sh = 0`` when that OR is zero. Each
operand becomes ``a_j >> sh``, which always fits in 16 bits. Two groups are
scaled per dump:

.. list-table::
   :header-rows: 1

   * - Group
     - Operands
     - Shift
   * - code, ``dll_type`` = NEMLP
     - ``c0 = E.I``, ``c1 = E.Q``, ``c2 = L.I``, ``c3 = L.Q``
     - block shift ``sh_c`` if ``dll_norm`` = 1, else ``9 + k`` with each
       operand taken as ``sat16(a_j >> (9 + k))``
   * - code, ``dll_type`` = DOT
     - ``c0 = E.I - L.I``, ``c1 = E.Q - L.Q`` (33 bits), ``c2 = P.I``,
       ``c3 = P.Q``
     - as above
   * - prompt
     - ``p0 = P.I``, ``p1 = P.Q``
     - block shift ``sh_p``

Code discriminator
~~~~~~~~~~~~~~~~~~

From the scaled code group:

.. list-table::
   :header-rows: 1

   * - ``dll_type``
     - Numerator ``n``
     - Denominator ``d``
   * - NEMLP (0)
     - ``c0*c0 + c1*c1 - c2*c2 - c3*c3``
     - ``c0*c0 + c1*c1 + c2*c2 + c3*c3``
   * - DOT (1)
     - ``c0*c2 + c1*c3``
     - ``c2*c2 + c3*c3``

With ``dll_norm`` = 1 the code discriminator is the quotient ``div(n, d)``.
With ``dll_norm`` = 0 it is ``sat16(n >> 15)``. A positive value means the
early tap holds more power than the late tap, so the code rate must rise.

The quotient ``div(n, d)`` is 0 when ``d`` is 0. Otherwise it is
``sign(n) * min(floor(|n| * 2^15 / d), 32767)``, so its magnitude is rounded
toward zero and full scale is plus or minus 32,767 (Q1.15). It is formed by a
pipelined restoring divider of 15 quotient bits and never by a divide
operator.

CORDIC
~~~~~~

The prompt angle and magnitude come from a 16-iteration vectoring CORDIC on
the scaled prompt ``(p0, p1)``.

1. Pre-rotation: if ``p0 < 0`` then ``X = -4*p0``, ``Y = -4*p1`` and
   ``Z = -32768``, else ``X = 4*p0``, ``Y = 4*p1`` and ``Z = 0``. X and Y are
   20-bit signed, which holds every intermediate value.
2. Iteration ``i`` from 0 to 15: if ``Y >= 0`` then ``X = X + (Y >> i)``,
   ``Y = Y - (X >> i)`` and ``Z = Z + A_i``, else ``X = X - (Y >> i)``,
   ``Y = Y + (X >> i)`` and ``Z = Z - A_i``. The right-hand sides use the
   values before the iteration, and ``Z`` wraps modulo 2^16.
3. The angle ``theta`` is the final ``Z`` and the magnitude is
   ``mag = (X * 39797) >> 18``, which removes the two guard bits and the
   CORDIC gain (39,797 is 2^16 divided by the gain of 16 iterations,
   1.646760).

.. list-table::
   :header-rows: 1

   * - ``i``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - ``A_i``
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1
     - 1
     - 0

``A_i`` is ``atan(2^-i)`` in binary angle units, rounded to nearest.

Carrier and frequency discriminators
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fold(x)`` maps a binary angle into the two-quadrant range: ``x - 32768``
for ``x >= 16384``, ``x + 32768`` for ``x < -16384`` and ``x`` otherwise.

.. list-table::
   :header-rows: 1

   * - Output
     - ``pll_type`` = COSTAS (0), data
     - ``pll_type`` = FOUR_QUAD (1), pilot
   * - ``pll_disc``
     - ``fold(theta)``
     - ``theta``
   * - ``fll_disc``
     - ``fold(theta - theta_prev)``
     - ``theta - theta_prev`` (modulo 2^16)

``theta_prev`` is the prompt angle of the channel's previous dump of the same
generation. ``fll_disc`` is 0 and ``prev_valid`` is 0 when there is none, that
is for the first dump after a start. Both carrier discriminators are in
cycles (unit 2^-16), the FLL discriminator per integration. A positive value
means the received carrier leads the replica.

C/N0 estimate
~~~~~~~~~~~~~

The estimate is the ratio of the squared mean of the prompt envelope to its
variance, filtered per channel. Per dump:

1. ``p = min(65535, floor(mag * 2^sh_p / 2^(9 + k)))``, the prompt envelope.
2. ``D = p * 256 - M``, where ``M`` is the channel's mean filter (24 bits,
   8 fraction bits). Then ``M = M + (D >> 4)``.
3. ``e = sat16(D >> 4)`` and ``V = V + ((e*e - V) >> 4)``, where ``V`` is the
   channel's variance filter (32 bits, 8 fraction bits).
4. ``x = 2*lg(M) - lg(V) - 256*(9 + k)``, with the new ``M`` and ``V``.
   ``lg(v)`` is 0 for ``v`` = 0, and otherwise ``256*b + f``, where ``b`` is
   the index of the highest set bit of ``v`` and ``f`` the eight bits below
   it (zeros shifted in below bit 0).
5. ``cn0 = min(65535, max(0, ((x * 49321) >> 14) + 7680))``.

``cn0`` is in dB-Hz with 8 fraction bits. 49,321 is ``10*log10(2)`` with 14
fraction bits and 7,680 is 30 dB, the conversion from an integration of
``2^k`` ms to one second. The estimate assumes that the integration lasts
``2^k`` ms and that the envelope lies well above the noise. It reads high below
about 30 dB-Hz, where the envelope mean is biased by noise.

Lock indicators
~~~~~~~~~~~~~~~

The phase lock indicator is ``c = div(p0*p0 - p1*p1, p0*p0 + p1*p1)``, the
cosine of twice the carrier phase error in Q1.15, filtered per channel as
``F = F + ((c - F) >> 4)`` (16 bits signed).

``phase_lock`` is 1 when ``F`` after the update is greater than
``pli_threshold`` (taken as a signed Q1.15 value). ``code_lock`` is 1 when
``cn0 >> 8`` is at least ``cn0_threshold``. Both are 0 while the channel's
dump count is below 16.

Per-channel state
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - ``seq``
     - 16
     - sequence number of the next dump record
   * - ``theta_prev``
     - 16
     - previous prompt angle
   * - ``M``
     - 24
     - envelope mean filter
   * - ``V``
     - 32
     - envelope variance filter
   * - ``F``
     - 16
     - phase lock filter
   * - ``count``
     - 5
     - dumps since the start, saturating at 16
   * - ``gen``
     - 2
     - generation of the last dump

A dump is the first of its generation when the channel has been cleared since
its last dump or when its ``gen`` differs from the stored one. The loop clears
a channel at its start initialization, and a core reset clears every channel.
A start waits until no update of the channel is pending, so a clear never
meets a dump of its own channel inside the combiner.
The first dump of a generation takes ``seq`` = 0. A single-lobe dump that is
the first of its generation, or finds ``count`` = 0, restarts the detectors:
the state is taken as ``M = p * 256``, ``V = 0``, ``F = c``, ``count = 0``
and no previous angle, and the updates above then apply. ``count`` advances
by one per single-lobe dump up to 16, and the lock indicators use the
advanced value. Every dump stores ``seq + 1`` and its own ``gen``.

A split-lobe dump sets ``count`` to 0 and leaves the other detector fields
unchanged. Its record and discriminator set carry ``code_disc``,
``pll_disc``, ``fll_disc``, ``sc_disc`` and ``cn0`` as 0, both lock
indicators and ``prev_valid`` as 0, and ``null_disc`` as 1.

Dump record
~~~~~~~~~~~

A dump record is eight beats on ring ``RING_DUMP``, beat 0 first.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 63:0
     - header: ``rec_type`` 1, ``length_beats`` 8, ``seq``, ``gen`` and
       ``ch`` of the dump, ``flags`` as below
   * - 0
     - 105:64
     - stream sample index of the boundary, ``chunk * 1024 + offset``
   * - 0
     - 127:106
     - zero
   * - 1
     - 15:0
     - ``code_disc``
   * - 1
     - 31:16
     - ``pll_disc``
   * - 1
     - 47:32
     - ``fll_disc``
   * - 1
     - 63:48
     - ``sc_disc`` (0 for every dump at present)
   * - 1
     - 79:64
     - ``cn0``
   * - 1
     - 80
     - ``phase_lock``
   * - 1
     - 81
     - ``code_lock``
   * - 1
     - 84:82
     - loop mode from the dump (``ctl.mode``)
   * - 1
     - 85
     - ``prev_valid``
   * - 1
     - 86
     - ``null_disc``
   * - 1
     - 95:87
     - zero
   * - 1
     - 127:96
     - subcarrier-delay offset from the dump (``ctl.sc_offset``)
   * - 2
     - 63:0, 127:64
     - lobe 0 VE, lobe 0 E
   * - 3
     - 63:0, 127:64
     - lobe 0 P, lobe 0 L
   * - 4
     - 63:0, 127:64
     - lobe 0 VL, lobe 0 DP
   * - 5 to 7
     - 
     - lobe 1 in the same layout as beats 2 to 4

Each tap occupies 64 bits, ``I`` in the low 32 bits and ``Q`` in the high 32
bits, as the lane delivered it.

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Meaning
   * - 0
     - split-lobe dump
   * - 1
     - overrun during the integration
   * - 2
     - a sum of either lobe saturated
   * - 3
     - the lanes applied a synchronization correction (``sync_applied``)
   * - 7:4
     - zero

Discriminator set
~~~~~~~~~~~~~~~~~

The discriminator set passed to the loop (``disc_t``) carries the channel,
generation, chunk and offset of the dump, the values of beat 1, and the
dump's ``ctl`` and ``cfg`` unchanged.

Split-lobe combination
~~~~~~~~~~~~~~~~~~~~~~

The rules below bind the split-lobe combination, which is not built yet. In
code-only mode the code discriminator uses the code taps without subcarrier
spacing and combines the two lobes in power. The FLL products, the C/N0
envelope and the phase lock indicator are then formed per lobe from each
lobe's own prompt and summed over the lobes. They are never formed from the
coherent split prompt, which is near zero at half a chip of code error and
would show no signal.

Reset
~~~~~

A core reset empties the combiner, discards any partial record, and clears
every channel's state. No dump is taken and no record or discriminator set is
offered while ``rst_n`` is low.
