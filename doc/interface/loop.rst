Loop unit
---------

The loop unit (``rb_loop``) closes the carrier and code loops of every
channel. It answers every discriminator set from the combiner with exactly one
NCO update to the scheduler, and every start initialization with one more.
The carrier loop is a third-order PLL with a second-order FLL assist, and the
code loop is a first-order DLL aided by the carrier. Split-lobe channels get
null updates until the split combination and the subcarrier-delay loop are
built.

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
   * - ``disc``
     - in
     - discriminator sets from the combiner (``rb_disc_if``); the loop
       drives ``clear`` and ``clear_ch`` on it
   * - ``update``
     - out
     - NCO updates to the scheduler (``rb_nco_update_if``)
   * - ``init``
     - in
     - start initializations from the scheduler (``rb_init_if``)

Configuration
~~~~~~~~~~~~~

The combiner and loop fields of the channel configuration (``loop_cfg_t``)
lie in registers CFG8 to CFG15.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - CFG8
     - 0
     - ``dll_type``
     - 0 NEMLP, 1 dot product
   * - CFG8
     - 1
     - ``dll_norm``
     - normalized code discriminator
   * - CFG8
     - 2
     - ``pll_type``
     - 0 Costas (data), 1 four-quadrant (pilot)
   * - CFG8
     - 3
     - ``loop_closed``
     - 0 answers every dump with a null update
   * - CFG8
     - 7:4
     - ``dump_ms_log2``
     - integration time ``2^k`` ms, used by the C/N0 estimate and the
       unnormalized code discriminator
   * - CFG8
     - 15:8
     - ``cn0_threshold``
     - code lock threshold, dB-Hz
   * - CFG8
     - 31:16
     - ``lobe_phase``
     - lobe phase constant of a split-lobe channel (not used yet)
   * - CFG9
     - 15:0
     - ``pll_k1``
     - PLL proportional gain
   * - CFG9
     - 31:16
     - ``pll_k2``
     - PLL first integrator gain
   * - CFG10
     - 15:0
     - ``pll_k3``
     - PLL second integrator gain
   * - CFG10
     - 31:16
     - ``fll_k1``
     - FLL gain into the frequency integrator
   * - CFG11
     - 15:0
     - ``fll_k2``
     - FLL gain into the frequency-rate integrator
   * - CFG11
     - 31:16
     - ``dll_k1``
     - DLL gain
   * - CFG12
     - 31:0
     - ``code_rate_nominal``
     - code rate at zero Doppler, unit 2^-32 chip per sample
   * - CFG13
     - 31:0
     - ``carrier_to_code``
     - chip rate over carrier frequency, unsigned, 32 fraction bits
   * - CFG14
     - 15:0
     - ``pli_threshold``
     - phase lock threshold, signed Q1.15

Gains
~~~~~

A gain field ``G`` holds a shift ``s = G[15:11]`` and a mantissa
``m = G[10:0]``. A gain applied to a discriminator ``e`` gives the term
``g(G, e) = (m * e) << (12 - s)`` for ``s <= 12`` and
``(m * e) >> (s - 12)`` for ``s > 12``, rounded toward minus infinity. A gain
of 0 turns its term off.

Loop state
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - ``w``
     - 48 signed
     - frequency integrator, unit 2^-48 cycle per sample
   * - ``a``
     - 48 signed
     - frequency-rate integrator, unit 2^-48 cycle per sample per dump
   * - ``gen``
     - 2
     - generation of the last start initialization

Closed update
~~~~~~~~~~~~~

With ``e_p = pll_disc``, ``e_f = fll_disc``, ``e_c = code_disc`` and the
channel's state, a closed update computes in this order:

1. ``a' = sat48(a + g(pll_k3, e_p) + g(fll_k2, e_f))``
2. ``w' = sat48(w + a' + g(pll_k2, e_p) + g(fll_k1, e_f))``
3. ``f = sat32((w' + g(pll_k1, e_p)) >> 16)``, the carrier rate
4. ``aid = (f * carrier_to_code) >> 32``, with ``f`` signed and
   ``carrier_to_code`` unsigned, the exact 64-bit product
5. ``r = min(2^30, max(0, code_rate_nominal + aid + g(dll_k1, e_c)))``, the
   code rate

``sat48`` and ``sat32`` clamp to the signed range of their width, and every
sum is formed exactly before it is clamped. The state becomes ``a'`` and
``w'``. The update carries ``carr_rate = f``, ``code_rate = r`` and mode
``MODE_PLL``, and the dump's ``sc_offset``, ``sync_toggle``, ``epoch_delta``
and ``sec_delta`` unchanged.

Null updates
~~~~~~~~~~~~

A discriminator set gets a null update, which carries the dump's ``ctl``
unchanged and leaves the state unchanged, in these cases, checked in order:

1. the channel has had no start initialization since reset, or the set's
   ``gen`` differs from the state's ``gen`` (a stale dump);
2. ``null_disc`` is 1 (a split-lobe dump);
3. ``loop_closed`` is 0. The update then carries mode ``MODE_OPEN``.

Every update carries the set's channel and generation and has ``write`` set,
so the scheduler clears the channel's update-pending flag. A stale update is
dropped by the scheduler.

Start initialization
~~~~~~~~~~~~~~~~~~~~

A start initialization for channel ``ch`` with generation ``gen``, carrier
rate ``f0`` and code rate ``r0`` sets ``a = 0``, ``w = f0 * 2^16`` and the
state's ``gen``. It clears the combiner's state of the channel (previous
prompt invalid, filters and sequence restarted), and writes an update with
generation ``gen`` carrying ``carr_rate = f0``, ``code_rate = r0``,
``sc_offset = 0``, mode ``MODE_CODE_ONLY``, ``sync_toggle = 0`` and zero
deltas. The first closed update of a single-lobe channel moves it to
``MODE_PLL``.

Order and timing
~~~~~~~~~~~~~~~~

Requests are handled one at a time, and updates leave in the order in which
their requests were taken. When both a start initialization and a
discriminator set wait, the start initialization is taken first. The update
is offered 2 cycles after a start initialization is taken, 3 cycles after a
discriminator set that gets a null update and 19 cycles after one that gets a
closed update. The next request can be taken in the cycle after the update
port accepts, so the loop answers one dump per 20 cycles.

The combiner offers a dump's discriminator set 35 cycles after taking it. A
dump therefore reaches its written update within 8,184 cycles of the lane
offering it, with a wide margin. The worst case is a dump from every lane at
once. Each lane offers at most one dump per job of at least 256 cycles, and
the last of ``LANES`` simultaneous dumps is answered within
``40 + 20 * LANES`` cycles (200 for eight lanes) when the record port and the
update port accept at once. That is less than a job, so no queue carries
over from one burst to the next.

Reset
~~~~~

A core reset abandons the request in progress and forgets every start
initialization, so each channel's dumps get null updates until its next
start. No request is taken and no update is offered while ``rst_n`` is low.
