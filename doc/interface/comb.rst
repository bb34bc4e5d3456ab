Combiner
--------

The combiner (``rb_comb``) collects the dumps of all lanes, forms the
discriminators and detectors of each dump, writes one dump record per dump to
the dump ring and passes the discriminators to the loop unit. A single-lobe
channel (``split`` = 0 in the dump) is processed from its lobe 0 sums. A
split-lobe channel carries one BPSK correlation per spectral lobe, and the
combiner joins the two lobes at dump time by rotations through the subcarrier
phase, as derived in the BOC-by-BPSK split correlator paper, section II
(equations 11 to 14). The code delay follows the lane's code NCO, and the
subcarrier delay is the code phase plus the loop's subcarrier-delay offset,
so the two are estimated separately.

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
   * - ``regs``
     - in
     - combiner register bus (``rb_reg_if``), range ``0x04000``
   * - ``e5_mode``
     - in
     - the E5 mode register, 1 for sideband mode
   * - ``sync_tol_signed``, ``sync_tol_magnitude``
     - out
     - the ``SYNC_SEARCH`` tolerances, to the synchronization unit

The parameter ``L1_CHANNELS`` tells the combiner which channels belong to the
E5 band.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Name
     - Reset
     - Meaning
   * - ``0x04000``
     - 15:0
     - ``SB_CAL``
     - 0
     - inter-path calibration angle ``c`` of the E5 sideband paths, unit
       2^-16 cycle: the phase of the E5L path minus that of the E5U path
   * - ``0x04004``
     - 7:0
     - ``SYNC_SEARCH.tol_signed``
     - 64
     - tolerance ``tol`` of a signed secondary search. A window of ``W``
       dumps locks when its best hypothesis scores at least
       ``T = W - ((W * tol) >> 8)`` and the second best less than ``T``
   * - ``0x04004``
     - 15:8
     - ``SYNC_SEARCH.tol_magnitude``
     - 80
     - tolerance ``tol`` of a secondary search on magnitude, used in the
       same way
   * - ``0x04008``
     - 3:0
     - ``CN0_AVG``
     - 4
     - the C/N0 estimate averages blocks of ``2^n`` dumps, with
       ``n = min(10, max(1, CN0_AVG))``
   * - ``0x04008``
     - 15:8
     - ``CN0_HYST``
     - 0
     - code lock hysteresis, dB. The loss threshold is
       ``max(0, cn0_threshold - CN0_HYST)``

The combiner only holds the two tolerances, and the synchronization unit's
section describes the search. Bits 31:16 of ``SB_CAL`` and of
``SYNC_SEARCH``, and bits 7:4 and 31:16 of the word at ``0x04008``, read as
zero and ignore writes.
Every other offset of the range is answered with an error. A register access is answered one
cycle after it is taken, and a write takes effect for dumps taken from the
next cycle on.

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

The combiner holds up to four dumps. It takes at most one dump per four
cycles and sustains one dump per eight cycles, the length of a record, when
the record port and the loop are ready. A dump is not taken in the cycle 14
cycles after the previous take, because its per-channel state read would then
meet that dump's state write. A dump's discriminator set is offered 63 cycles
after the dump is taken, and its record from the same cycle. When every lane
offers a dump at once, the last of ``LANES`` dumps is taken within
``4 * LANES + 1`` cycles and offered within ``67 + 8 * LANES`` cycles when the
record port accepts at once (131 cycles for eight lanes), which is well below
one job of 256 cycles.

Notation
~~~~~~~~

Every quantity is an integer. ``x >> s`` is an arithmetic shift to the right,
which rounds toward minus infinity, and ``x << s`` a shift to the left.
``sat16(x)`` clamps to -32,768 to 32,767. The sums of a tap are ``I`` (bits
31:0 of the tap) and ``Q`` (bits 63:32), and a complex value ``z`` has parts
``z.I`` and ``z.Q``. ``Z[l][t]`` is the sum of tap ``t`` of lobe ``l`` from
the dump. ``k`` is the loop configuration field ``dump_ms_log2``. An angle is
a 16-bit two's complement binary angle, unit 2^-16 cycle, so -32,768 is half a
cycle, and angle sums wrap modulo 2^16.

Combination form
~~~~~~~~~~~~~~~~

Every dump is processed in one of three forms.

.. list-table::
   :header-rows: 1

   * - Form
     - Dumps
     - Carrier and phase lock from
   * - single
     - ``split`` = 0
     - lobe 0 prompt
   * - coherent
     - ``split`` = 1 and ``ctl.mode`` other than ``MODE_OPEN``,
       ``MODE_CODE_ONLY`` and ``MODE_FLL``
     - coherent split prompt ``C_P``
   * - envelope
     - ``split`` = 1 and ``ctl.mode`` = ``MODE_OPEN``, ``MODE_CODE_ONLY`` or
       ``MODE_FLL``
     - each lobe's own prompt, summed over the lobes

In the envelope form the subcarrier-delay control is held, and the FLL
products and the phase lock indicator are formed per lobe and summed. They are
never formed from the coherent split prompt, which is near zero at half a chip
of code error, or when the subcarrier delay has moved by a quarter subcarrier
period, and would then show no signal. The frequency lock mode uses the
envelope form for this reason, so that a channel can regain frequency lock
after an outage during which its subcarrier delay drifted. The code
discriminator and the C/N0 estimate combine the lobes in power in every
form, so the code s-curve is the wide BPSK envelope with no false zeros.

Lobe rotation
~~~~~~~~~~~~~

A split-lobe dump's early, prompt, late and data prompt sums of both lobes
are rotated through the subcarrier phase before any discriminator is formed.

1. Subcarrier angle: ``u = sc_offset * lobe_ratio`` (``ctl.sc_offset``
   signed, the dump's ``lobe_ratio`` unsigned, exact 48-bit product) and
   ``b = u >> 27`` taken modulo 2^16. This is the subcarrier phase that the
   subcarrier-delay offset adds to the lane's lobe phase.
2. Lobe phase: ``h = lobe_phase >> 1`` with ``lobe_phase`` (CFG8[31:16])
   unsigned, and ``c = SB_CAL`` when the channel is an E5 channel and
   ``e5_mode`` is sideband, else ``c = 0``.
3. Rotation angles: ``a1 = h - b`` for lobe 1 and ``a0 = b - h - c`` for
   lobe 0, modulo 2^16.
4. Scaling: ``sh_r`` is the block shift of the group of the 16 values
   ``I`` and ``Q`` of ``Z[l][t]`` for both lobes and ``t`` = E, P, L and DP,
   with ``m - 13`` in place of ``m - 14`` (see block scaling), so each scaled
   value ``s = a >> sh_r`` lies in -16,384 to 16,383.
5. ``R[l][t] = rot(s[l][t], a_l)``, the rotation CORDIC below.
6. ``C_t = (R[1][t] + R[0][t]) >> 1`` and ``D_t = (R[1][t] - R[0][t]) >> 1``
   for ``t`` = P and DP, per component.

``lobe_phase`` is the phase of lobe 0's signal relative to lobe 1's: 32,768
(half a cycle) for sine-phased BOC, whose lower lobe arrives with the opposite
sign, and 0 for cosine-phased BOC, for BOC(1,1) of TMBOC and CBOC pilots
tracked as cosine or sine BOC(1,1) as configured, and for AltBOC(15,10) in
both E5 modes. In the two-lobe approximation the lobe sums are
``Z[1] = A R e^{j(t1 + e)}`` and ``Z[0] = A R e^{j(t0 - e)}``, where ``e`` is
the subcarrier phase of the received signal minus that of the lane's lobe
phase and ``b``. The rotations bring both lobes to one phase reference, so
``C_P`` is ``A R cos(e)`` at the carrier phase error and ``D_P`` is
``j A R sin(e)``. ``C_P`` is the split correlator's prompt, the sum that a
direct BOC correlator with the subcarrier at the estimated subcarrier delay
would give.

Rotation CORDIC
~~~~~~~~~~~~~~~

``rot(s, a)`` rotates ``(x, y) = (s.I, s.Q)`` by the angle ``a``, that is
multiplies ``x + jy`` by ``e^{j 2 pi a / 65536}``.

1. Pre-rotation: if ``a >= 16384`` or ``a < -16384`` then ``X = -4*x``,
   ``Y = -4*y`` and ``Z = a - 32768`` (modulo 2^16), else ``X = 4*x``,
   ``Y = 4*y`` and ``Z = a``. X and Y are 20-bit signed.
2. Iteration ``i`` from 0 to 15: if ``Z >= 0`` then ``X = X - (Y >> i)``,
   ``Y = Y + (X >> i)`` and ``Z = Z - A_i``, else ``X = X + (Y >> i)``,
   ``Y = Y - (X >> i)`` and ``Z = Z + A_i``, with the values before the
   iteration on the right-hand sides.
3. The result is ``((X * 39797) >> 18, (Y * 39797) >> 18)``.

``A_i`` are those of the vectoring CORDIC below. The product with 39,797
removes the two guard bits and the CORDIC gain (39,797 is 2^16 divided by
the gain of 16 iterations, 1.646760).

Operands
~~~~~~~~

The discriminators are formed from the following complex operands. For a
split-lobe dump the rotated values are taken back to the scale of the sums,
``W(v) = v << sh_r``.

.. list-table::
   :header-rows: 1

   * - Operand
     - Single
     - Coherent and envelope
   * - ``Ea``, ``Pa``, ``La``
     - ``Z[0][E]``, ``Z[0][P]``, ``Z[0][L]``
     - ``W(R[1][E])``, ``W(R[1][P])``, ``W(R[1][L])``
   * - ``Eb``, ``Pb``, ``Lb``
     - 0
     - ``W(R[0][E])``, ``W(R[0][P])``, ``W(R[0][L])``
   * - ``VEa``, ``VLa``
     - ``Z[0][VE]``, ``Z[0][VL]``
     - ``Z[1][VE]``, ``Z[1][VL]``
   * - ``VEb``, ``VLb``
     - 0
     - ``Z[0][VE]``, ``Z[0][VL]``
   * - ``X``
     - ``Z[0][P]``
     - ``W(C_P)``
   * - ``Xd``
     - 0
     - ``W(D_P)``
   * - ``S``
     - ``Z[0][DP]``
     - ``W(C_DP)``

Block scaling
~~~~~~~~~~~~~

Ratios are formed from 16-bit operands. A group of signed operands
``a_0 .. a_n`` is scaled by ``sh = max(0, m - 14)``, where ``m`` is the index
of the highest set bit of the OR over the group of ``a_j xor (a_j >> 63)``
(the one's complement magnitude), and ``sh = 0`` when that OR is zero. Each
operand becomes ``a_j >> sh``, which always fits in 16 bits. Five groups are
scaled per dump:

.. list-table::
   :header-rows: 1

   * - Group
     - Operands
     - Shift
   * - code, ``dll_type`` = NEMLP
     - ``c0 .. c7`` = I and Q of ``Ea``, ``Eb``, ``La``, ``Lb``
     - block shift ``sh_c`` if ``dll_norm`` = 1, else ``9 + k`` with each
       operand taken as ``sat16(a_j >> (9 + k))``
   * - code, ``dll_type`` = DOT
     - ``c0 .. c3`` = I and Q of ``Ea - La`` and ``Eb - Lb`` (34 bits),
       ``c4 .. c7`` = I and Q of ``Pa`` and ``Pb``
     - as above
   * - prompt
     - ``p0 = X.I``, ``p1 = X.Q``
     - block shift ``sh_p``
   * - lobe prompt
     - ``q0 .. q3`` = I and Q of ``Pa`` and ``Pb``
     - block shift ``sh_q``
   * - subcarrier
     - ``x0 .. x3`` = I and Q of ``X`` and ``Xd``
     - block shift
   * - side peak
     - ``v0 .. v7`` = I and Q of ``VEa``, ``VEb``, ``VLa``, ``VLb``
     - block shift

For a single-lobe dump every ``b`` operand is zero, so the code and prompt
groups give the values of lobe 0 alone.

Code discriminator
~~~~~~~~~~~~~~~~~~

From the scaled code group:

.. list-table::
   :header-rows: 1

   * - ``dll_type``
     - Numerator ``n``
     - Denominator ``d``
   * - NEMLP (0)
     - ``c0^2 + c1^2 + c2^2 + c3^2 - c4^2 - c5^2 - c6^2 - c7^2``
     - ``c0^2 + c1^2 + ... + c7^2``
   * - DOT (1)
     - ``c0*c4 + c1*c5 + c2*c6 + c3*c7``
     - ``c4^2 + c5^2 + c6^2 + c7^2``

With ``dll_norm`` = 1 the code discriminator is the quotient ``div(n, d)``.
With ``dll_norm`` = 0 it is ``sat16(n >> 15)``. A positive value means the
early tap holds more power than the late tap, so the code rate must rise. For
a split-lobe dump this is the lobe-power envelope discriminator, the same in
every form.

The quotient ``div(n, d)`` is 0 when ``d`` is 0. Otherwise it is
``sign(n) * min(floor(|n| * 2^15 / d), 32767)``, so its magnitude is rounded
toward zero and full scale is plus or minus 32,767 (Q1.15). It is formed by a
pipelined restoring divider of 15 quotient bits and never by a divide
operator.

Subcarrier discriminator
~~~~~~~~~~~~~~~~~~~~~~~~

The subcarrier discriminator compares the split prompt with the subcarrier
rotated one eighth of a cycle early (``Es = C_P - j D_P``) and late
(``Ls = C_P + j D_P``), as a normalized early-minus-late power
discriminator, ``(|Es|^2 - |Ls|^2) / (|Es|^2 + |Ls|^2)``. From the scaled
subcarrier group it is

``sc_disc = div(2 * (x0*x3 - x1*x2), x0^2 + x1^2 + x2^2 + x3^2)``

for a split-lobe dump in either form, and 0 for a single-lobe dump. It
approximates ``sin(2e)`` in Q1.15. A positive value means the received
subcarrier leads, so ``sc_offset`` must rise. Its zeros at ``e`` = 0 and half
a subcarrier cycle are both stable, which the side-peak measurement resolves.
The offset ``sc_offset`` is in units of 2^-32 chip, and the fine delay is the
code phase plus ``sc_offset``.

Side-peak measurement
~~~~~~~~~~~~~~~~~~~~~

``sp_disc`` is the lobe-power early-minus-late discriminator of the
very-early and very-late taps, from the scaled side-peak group:

``sp_disc = div(v0^2 + v1^2 + v2^2 + v3^2 - v4^2 - v5^2 - v6^2 - v7^2, v0^2 + ... + v7^2)``

for every dump. With ``vel_off`` set to half a subcarrier period it measures
the envelope at the two positions where a lock on the nearest side peak
would put the main peak. A positive value means more power lies at the very
early tap, that is at a higher code phase than the prompt. The envelope
delay and the fine delay (code phase plus ``sc_offset``) agree on the main
peak, so the loop compares ``sp_disc`` and ``sc_offset`` to find a lock half
a subcarrier period away.

Symbol values
~~~~~~~~~~~~~

``sym_p = sat16(X.I >> (9 + k))`` and ``sym_dp = sat16(S.I >> (9 + k))`` are
the in-phase prompt and data prompt at a fixed scale, for bit and secondary
code synchronization and soft symbols. For a split-lobe dump they are the
in-phase parts of the coherent split prompt and data prompt, which carry the
data only when the carrier and subcarrier are locked.

``sym_p0`` is lobe 0's own term of the coherent split prompt at the same
scale, ``sym_p0 = sat16(Pb.I >> (10 + k))`` for a split-lobe dump, and equal
to ``sym_p`` for a single-lobe dump. The synchronization unit searches the
lobe 0 pilot's secondary code on it, because the coherent split prompt mixes
the secondary codes of the two lobes.

``sym_dp0`` and ``sym_dp1`` are the two lobes' own terms of the coherent
split data prompt at the same scale. For a split-lobe dump
``sym_dp0 = sat16(W(R[0][DP]).I >> (10 + k))`` and
``sym_dp1 = sat16(W(R[1][DP]).I >> (10 + k))``, so their sum is ``sym_dp``
up to rounding when nothing saturates. For a single-lobe dump ``sym_dp0 = sym_dp`` and
``sym_dp1 = 0``. They give one symbol stream per lobe when the two lobes
carry different messages.

CORDIC
~~~~~~

Angles come from a 16-iteration vectoring CORDIC on a scaled pair
``(x, y)``: the prompt ``(p0, p1)`` gives ``theta``, and the lobe prompts
``(q0, q1)`` and ``(q2, q3)`` give ``phi_a`` and ``phi_b``.

1. Pre-rotation: if ``x < 0`` then ``X = -4*x``, ``Y = -4*y`` and
   ``Z = -32768``, else ``X = 4*x``, ``Y = 4*y`` and ``Z = 0``. X and Y are
   20-bit signed, which holds every intermediate value.
2. Iteration ``i`` from 0 to 15: if ``Y >= 0`` then ``X = X + (Y >> i)``,
   ``Y = Y - (X >> i)`` and ``Z = Z + A_i``, else ``X = X - (Y >> i)``,
   ``Y = Y + (X >> i)`` and ``Z = Z - A_i``. The right-hand sides use the
   values before the iteration, and ``Z`` wraps modulo 2^16.
3. The angle is the final ``Z``.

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
For a four-quadrant PLL ``g(x) = x``, for a Costas PLL ``g(x) = fold(x)``.

.. list-table::
   :header-rows: 1

   * - Output
     - Single and coherent
     - Envelope
   * - ``pll_disc``
     - ``g(theta)``
     - ``g(theta)``
   * - ``fll_disc``
     - ``g(theta - theta_prev)``
     - ``(g(phi_a - prev_a) + g(phi_b - prev_b)) >> 1``

``pll_type`` = COSTAS (0) is used for data channels and FOUR_QUAD (1) for
pilots. ``theta_prev``, ``prev_a`` and ``prev_b`` are the angles stored by
the channel's previous dump (see per-channel state). The angle differences are
taken modulo 2^16 before ``g``, and the envelope sum is formed in 17 bits.
``fll_disc`` is 0 and ``prev_valid`` is 0 when the detectors restart or the
form changes (see per-channel state). Both carrier discriminators are in cycles (unit 2^-16),
the FLL discriminator per integration. A positive value means the received
carrier leads the replica.

C/N0 estimate
~~~~~~~~~~~~~

The estimate is the variance summing method of the thesis on future satellite
navigation receivers (section 5.5, equations 5.42 to 5.44), applied to the
prompt power of each dump and averaged over blocks of dumps. For a prompt
power ``P`` that is the sum of ``mu`` independent complex lobe powers, each
with Gaussian noise of power ``N`` and a total signal power ``S`` over the
lobes, the moments are ``E[P] = S + mu*N`` and ``var(P) = 2*S*N + mu*N^2``.
Then ``E[P]^2 - mu*var(P) = S^2``, so ``S`` follows without the bias of the
noise power, and ``mu*N = E[P] - S``. The signal-to-noise ratio of one dump is

``rho = S / N = S * (E[P] + S) / var(P)``

and ``C/N0 = rho / 2^k`` per millisecond. For a single lobe (``mu`` = 1)
this is the thesis's estimate with ``P_av = S`` and ``N_v = N / 2``. For a
split-lobe channel the two lobes carry half of the signal each and
independent noise of the same power, so ``mu`` = 2 gives the C/N0 of the
correlated component over both lobes. The lobe powers are summed in every
form, so the estimate does not depend on the subcarrier or carrier phase, the
data bits or the form.

1. Dump power. ``w = q0^2 + q1^2 + q2^2 + q3^2`` from the scaled lobe prompt
   group, so a single-lobe dump gives the power of its lobe 0 prompt. With
   ``e = 2*sh_q - 2*k - 22``, ``P = min(2^22 - 1, w << e)`` for ``e >= 0``
   and ``P = min(2^22 - 1, w >> -e)`` otherwise.
2. Block sums. The channel holds ``acc_p`` (32 bits), ``acc_q`` (54 bits),
   the dumps ``blk`` summed in the present block (11 bits), the averaging
   setting ``blk_n`` that the block started with (4 bits), the estimate
   ``est`` (16 bits) and the lock state ``lock``. A dump that restarts the
   detectors takes ``acc_p = P``, ``acc_q = P*P``, ``blk = 1``,
   ``blk_n = n``, ``est = 0`` and ``lock = 0``. Otherwise, with ``n`` from
   ``CN0_AVG``, a dump that finds ``blk_n`` different from ``n`` starts a
   new block the same way but keeps ``est`` and ``lock``. A dump that finds
   ``blk = 2^n`` closes the block: it forms a new estimate from the stored
   sums and starts a new block with its own ``P``. Any other dump adds
   ``P`` to ``acc_p`` and ``P*P`` to ``acc_q`` and advances ``blk``.

   When ``n`` is above 4 a block is also cut into short blocks of 16 dumps,
   whose sums ``sh_p`` (26 bits) and ``sh_q`` (48 bits) the channel holds as
   well. A dump that starts a block takes ``sh_p = P`` and ``sh_q = P*P``,
   and so does a dump that finds ``blk`` a nonzero multiple of 16 below
   ``2^n`` with ``blk_n = n``. That dump first forms a short estimate from
   ``sh_p`` and ``sh_q`` by step 3 with 4 in place of ``n`` (and ``sh_p``,
   ``sh_q`` in place of ``acc_p``, ``acc_q``). Any other dump adds ``P`` to
   ``sh_p`` and ``P*P`` to ``sh_q``. A short estimate is used only for the
   loss of code lock and is never stored or reported.
3. Estimate from a closed block, with ``mu`` = 2 when the closing dump is
   split-lobe and 1 otherwise, and ``k`` of the closing dump:

   * ``T = acc_p^2`` and ``D = (acc_q << n) - T``, which is never negative,
   * ``R = T - mu*D``,
   * if ``acc_p`` = 0 or ``R <= 0`` the estimate is 0,
   * else if ``D`` = 0 it is 65,535,
   * else ``s = lg(R) >> 1``, ``a = lg(acc_p)``,
     ``x = s + a + gl(max(0, a - s)) - lg(D)`` and the estimate is
     ``min(65535, max(0, (((x - 4096*k) * 49321) >> 18) + 7680))``.

   ``T``, ``D`` and ``R`` are ``2^(2n)`` times ``E[P]^2``, ``var(P)`` and
   ``S^2`` of the block, so ``x`` is ``log2(rho)`` with 12 fraction bits and
   the estimate is ``10*log10(rho / 2^k) + 30`` in dB-Hz.

The estimate ``cn0`` of a dump is ``est`` after the dump, in dB-Hz with 8
fraction bits. It is 0 until the first block of the generation has closed,
that is for the first ``2^n`` dumps. 49,321 is ``10*log10(2)`` with 14
fraction bits, and 7,680 is 30 dB, the conversion from ``2^k`` ms to one
second.

``lg(v)`` for ``v >= 1`` is a base-2 logarithm with 12 fraction bits. With
``b`` the index of the highest set bit of ``v``, ``f`` the 12 bits below it
(zeros shifted in below bit 0), ``i = f >> 8`` and ``t = f & 255``,

``lg(v) = 4096*b + LG[i] + (((LG[i+1] - LG[i]) * t) >> 8)``.

``gl(y)`` is ``log2(1 + 2^(-y / 4096))`` with 12 fraction bits. It is 0 for
``y >= 65536``, and otherwise, with ``j = y >> 11`` and
``t = (y >> 3) & 255``,

``gl(y) = GL[j] + (((GL[j+1] - GL[j]) * t) >> 8)``.

``s + a + gl(a - s)`` is ``log2(S * (acc_p + S))`` with ``S = sqrt(R)``. The
tables are ``LG[i] = round(4096 * log2(1 + i/16))`` and
``GL[j] = round(4096 * log2(1 + 2^(-j/2)))``:

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
   * - ``LG[0..16]``
     - 0, 358, 696, 1016, 1319, 1607, 1882, 2145, 2396, 2637, 2869, 3092,
       3307, 3514, 3715, 3908, 4096
   * - ``GL[0..32]``
     - 4096, 3160, 2396, 1789, 1319, 962, 696, 501, 358, 256, 182, 129, 92,
       65, 46, 33, 23, 16, 12, 8, 6, 4, 3, 2, 1, 1, 1, 1, 0, 0, 0, 0, 0

The estimate refers to the component that the prompt correlates, which is
the pilot of a signal with a pilot and a data component, and includes the
quantization and wipeoff loss of the samples. Its bias is that of the ratio
``rho`` averaged over blocks, that is of the mean of ``10^(est / 2560)``,
expressed in dB. With blocks of 128 or more dumps at 1 ms it lies within
1 dB from 30 to 50 dB-Hz and within 0.2 dB from 35 dB-Hz up, for single-lobe
and split-lobe channels (``make dumplevel-cn0``). The mean of the readings in
dB is lower where ``R`` can come out negative. A split-lobe channel at
30 dB-Hz gives ``R <= 0`` in about one block in eight at 128 dumps, and the
block readings then need 1,024 dumps to average within 1 dB in dB. Blocks of
16 dumps read about 1 dB high. On noise alone ``R`` is positive in about half
of the blocks, and then small. The power ``P`` saturates above about
66 dB-Hz, where the estimate reads too high.

Lock indicators
~~~~~~~~~~~~~~~

The phase lock indicator is ``c = div(p0*p0 - p1*p1, p0*p0 + p1*p1)`` in the
single and coherent forms and
``c = div(q0*q0 - q1*q1 + q2*q2 - q3*q3, q0*q0 + q1*q1 + q2*q2 + q3*q3)`` in
the envelope form, the cosine of twice the carrier phase error in Q1.15. It
is filtered per channel as ``F = F + ((c - F) >> 4)`` (16 bits signed).
``phase_lock`` is 1 when ``F`` after the update is greater than
``pli_threshold`` (taken as a signed Q1.15 value), and 0 while the
channel's dump count is below 16.

The code lock detector has hysteresis. ``lock`` changes only at a dump that
closes a block. When ``lock`` is 0 it becomes 1 if ``est >> 8`` (the new
estimate) is at least ``cn0_threshold``, the gain threshold. When ``lock`` is
1 it becomes 0 if ``est >> 8`` is below the loss threshold
``max(0, cn0_threshold - CN0_HYST)``. A short estimate whose whole dB
(``>> 8``) are below the loss threshold also clears ``lock``, so a lost signal
drops code lock within 16 to 32 dumps of its loss however long the blocks
are, while gaining lock always takes a whole block. ``code_lock`` is ``lock``
after the dump. For 1 ms dumps, blocks of 128 dumps and a hysteresis of a few dB, a
gain threshold near 37 dB-Hz refuses noise and holds a channel at 45 dB-Hz.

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
     - previous prompt angle, ``phi_a`` of the previous dump in the envelope
       form (``prev_a``)
   * - ``prev_b``
     - 16
     - ``phi_b`` of the previous dump
   * - ``env``
     - 1
     - the previous dump was processed in the envelope form
   * - ``acc_p``
     - 32
     - sum of the dump powers of the present block
   * - ``acc_q``
     - 54
     - sum of the squared dump powers of the present block
   * - ``blk``
     - 11
     - dumps in the present block
   * - ``blk_n``
     - 4
     - averaging setting ``n`` of the present block
   * - ``sh_p``
     - 26
     - sum of the dump powers of the present short block
   * - ``sh_q``
     - 48
     - sum of the squared dump powers of the present short block
   * - ``est``
     - 16
     - C/N0 estimate of the last closed block
   * - ``lock``
     - 1
     - code lock state
   * - ``F``
     - 16
     - phase lock filter
   * - ``count``
     - 5
     - dumps since the detectors restarted, saturating at 16
   * - ``gen``
     - 2
     - generation of the last dump

A dump is the first of its generation when the channel has been cleared since
its last dump or when its ``gen`` differs from the stored one. The loop clears
a channel at its start initialization, and a core reset clears every channel.
A start waits until no update of the channel is pending, so a clear never
meets a dump of its own channel inside the combiner.
The first dump of a generation takes ``seq`` = 0. A dump restarts the
detectors when it is the first of its generation or finds ``count`` = 0. A
restart takes the state as ``F = c``, ``count = 0`` and no previous angle,
and the updates above then apply. The C/N0 block state restarts as given
under C/N0 estimate. A dump processed in the envelope form while ``env`` is
0, or in another form while ``env`` is 1, has no previous angle but keeps
``F``, ``count`` and the C/N0 block state, so the lock indicators carry on
when the loop switches a split-lobe channel to subcarrier tracking.
``count`` advances by one per dump up to 16, and the phase lock indicator
uses the advanced value. Every dump stores ``seq + 1``, its own ``gen`` and
``env``, ``phi_b`` as ``prev_b``, and ``phi_a`` (envelope form) or
``theta`` (other forms) as ``theta_prev``.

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
     - ``sc_disc``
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
     - ``null_disc``, always 0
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
generation, chunk and offset of the dump, the values of beat 1, the dump's
``split``, ``sync_applied``, ``int_len`` and the lobe 0 pilot's secondary
code (``sec_base`` and ``sec_len``, which the lane copies from the channel
configuration, and the dump's ``sec_idx[0]``), ``sp_disc``, ``sym_p``,
``sym_dp``, ``sym_p0``, ``sym_dp0`` and ``sym_dp1``, and the dump's ``ctl``
and ``cfg`` unchanged. ``null_disc`` is always 0, because every dump is
combined.

The synchronization settings ``sym``, ``bit_win`` and ``sec_win`` and the
``data_en`` flag are passed from the dump unchanged. ``data_idx[l]`` is the
secondary index of lobe ``l``'s data code, ``sec_idx[2l + 1]`` of the dump
when its ``data_sec[l]`` is 1, and ``sec_idx[0]`` otherwise, for ``l`` = 0
and 1.

AltBOC spacing
~~~~~~~~~~~~~~

The lobe-power envelope of AltBOC(15,10) is used with an early-late spacing
of at most 0.33 chip. A commit of an AltBOC channel with ``2 * el_off`` above
that limit (``el_off`` above 168) is refused with ``CFG_ERR_ALTBOC_EL``, so
the combiner never sees a wider spacing on an AltBOC channel.

Reset
~~~~~

A core reset empties the combiner, discards any partial record, and clears
every channel's state. No dump is taken and no record or discriminator set is
offered while ``rst_n`` is low.
