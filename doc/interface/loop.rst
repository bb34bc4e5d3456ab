Loop unit
---------

The loop unit (``rb_loop``) closes the carrier, code and subcarrier loops of
every channel. It answers every discriminator set from the combiner with
exactly one NCO update to the scheduler, and every start initialization with
one more. The carrier loop is a third-order PLL with a second-order FLL
assist, and the code loop is a first-order DLL aided by the carrier. A
split-lobe channel also runs the subcarrier-delay loop (SDLL), which steers
``ctl.sc_offset``, with the ambiguity sequencing of the BOC-by-BPSK split
correlator paper (section IV) and a side-peak consistency check. Doppler
aiding from the host is fed forward into the carrier rate, and a lock
monitor opens and closes the loops as the lock indicators change, after the
data monitoring system of the thesis on future satellite navigation
receivers (section 5.5).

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
   * - ``regs``
     - in
     - register accesses from the host (``rb_reg_if``), unit
       ``REG_UNIT_LOOP``
   * - ``irq_lock``
     - out
     - one-cycle event, cause IRQ_LOCK (``irq_event[9]``)
   * - ``irq_coast_timeout``
     - out
     - one-cycle event, cause IRQ_COAST_TIMEOUT (``irq_event[12]``)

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
     - code lock gain threshold, dB-Hz (combiner)
   * - CFG8
     - 31:16
     - ``lobe_phase``
     - lobe phase constant of a split-lobe channel (combiner)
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
     - DLL gain of single-lobe channels and of split-lobe channels in
       code-only mode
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
   * - CFG14
     - 31:16
     - ``sdll_k1``
     - SDLL gain
   * - CFG15
     - 15:0
     - ``sc_half_period``
     - half a subcarrier period, unsigned, unit 2^-16 chip (AltBOC(15,10)
       21,845, BOC(1,1) 32,768), 0 turning the side-peak check off
   * - CFG15
     - 31:16
     - ``dll_k2``
     - narrow DLL gain of a split-lobe channel outside code-only mode

Registers
~~~~~~~~~

The loop holds its own registers behind its register port. Word addresses are
those seen on the port (see "Registers" above). An access to a word address
that is not listed, or a write to a read-only register, is answered with an
error and changes nothing. Byte strobes apply per byte, and bits not listed
read as zero and ignore writes. All registers reset with the core.

Global loop registers, byte offsets from ``0x05000``:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
     - Reset
     - Meaning
   * - 0x00
     - LOOP_SETTLE
     - RW
     - 15:0 ``settle_threshold``, 31:16 ``settle_dumps``
     - 0x0010_0800
     - code-only settling: threshold on the filtered code discriminator
       (unsigned, unit of ``code_disc``) and dumps it must hold
   * - 0x04
     - LOOP_FLOCK
     - RW
     - 15:0 ``flock_threshold``, 31:16 ``flock_dumps``
     - 0x0008_0200
     - frequency lock: threshold on ``|fll_disc|`` (unsigned, unit
       2^-16 cycle per integration) and dumps it must hold before the PLL
       closes
   * - 0x08
     - LOOP_COAST
     - RW
     - 15:0 ``coast_timeout``, 31:16 ``pll_grace``
     - 0x0014_03E8
     - coast time limit in dumps (0 coasts without limit), and the dumps
       after a channel enters its tracking mode during which the lock
       indicators are not acted on
   * - 0x0C
     - LOOP_SIDEPEAK
     - RW
     - 3:0 ``sp_limit``, 30:16 ``sp_threshold``
     - 0x0000_0003
     - side-peak events that return a channel to code-only mode (0 never),
       and the bound on ``|sp_disc|`` within which the code estimate is
       trusted (0 trusts it always)
   * - 0x10
     - LOOP_AID_LIMIT
     - RW
     - 31:0 ``aid_limit``
     - 0xFFFF_FFFF
     - aiding jump limit, unsigned, unit 2^-32 cycle per sample
   * - 0x14
     - LOOP_EVENTS
     - RW
     - 15:0 ``sp_total``, 31:16 ``coast_total``
     - 0
     - side-peak steps and coast timeouts of all channels, each saturating
       at 65,535. A write with any strobe set clears both

Per-channel loop registers, byte offsets from the channel block
(``0x10000 + 0x100 * c``):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
     - Reset
     - Meaning
   * - 0xC0
     - AID_RATE
     - RW
     - 31:0
     - 0
     - aiding carrier rate, signed, unit 2^-32 cycle per sample (the unit
       of ``carr_rate``)
   * - 0xC4
     - AID_CTL
     - RW
     - 0 ``aid_valid``, 1 ``monitor``
     - 0
     - aiding is applied while ``aid_valid`` is 1, and the lock monitor
       runs while ``monitor`` is 1
   * - 0xC8
     - LOOP_STATUS
     - RO
     - 2:0 ``mode``, 3 ``aid_on``, 7:4 ``sp_events``, 15:8 ``sp_steps``,
       31:16 ``count``
     - 0
     - the channel's loop state after its last closed update or start
       initialization, or 0 for a channel with no start initialization
       since reset

The aiding rate is held in a single-port RAM without write mask. A write with
some strobes low is performed as a read followed by a write of the merged
word, and the loop takes no discriminator set between the two. Neither register is
shadowed, and both are read by an update when its discriminator set is taken.
The global registers are also sampled when the set is taken, so an update
uses one consistent set of values.

Gains
~~~~~

A gain field ``G`` holds a shift ``s = G[15:11]`` and a mantissa
``m = G[10:0]``. A gain applied to a discriminator ``e`` gives the term
``g(G, e) = (m * e) << (12 - s)`` for ``s <= 12`` and
``(m * e + 2^(s - 13)) >> (s - 12)`` for ``s > 12``, that is rounded to
nearest with a half rounded up. A gain of 0 turns its term off.

The carrier rate ``res`` and the code aiding term ``aid`` below are rounded
the same way. Every term of the carrier, code and subcarrier rates is
therefore rounded to nearest and none is truncated, because the bias of a
truncation leaves a first-order loop with a standing error that cancels it.
The lock filter ``cf`` is not a rate and keeps its truncation. So does the
average ``w_avg``, whose truncation moves it by less than 2^-10 of a carrier
rate unit.

Loop state
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - ``a``
     - 48 signed
     - frequency-rate integrator, unit 2^-48 cycle per sample per dump
   * - ``w``
     - 48 signed
     - frequency integrator, unit 2^-48 cycle per sample, which holds only
       the residual while aiding is applied
   * - ``w_avg``
     - 48 signed
     - average of ``w`` over the last 64 or so dumps of tracking, in the
       unit of ``w``, from which a coast starts
   * - ``gen``
     - 2
     - generation of the last start initialization
   * - ``mode``
     - 3
     - loop mode (``loop_mode_t``), never ``MODE_OPEN``
   * - ``aid_on``
     - 1
     - aiding was applied in the last update
   * - ``aid_prev``
     - 32 signed
     - aiding rate of the last update that applied aiding
   * - ``cf``
     - 16 signed
     - filtered code discriminator
   * - ``cf_valid``
     - 1
     - ``cf`` holds a value
   * - ``count``
     - 16
     - dumps counted in the present mode (settling, frequency lock, coast,
       or tracking since the PLL closed), saturating at 65,535
   * - ``sp_events``
     - 4
     - side-peak events since the channel last entered its tracking mode
       from code-only mode, saturating at 15
   * - ``sp_steps``
     - 8
     - side-peak steps since the start, saturating at 255

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
     - Carrier
     - Code
     - Subcarrier delay
   * - ``MODE_OPEN``
     - 0
     - (update only, ``loop_closed`` = 0)
     -
     -
   * - ``MODE_CODE_ONLY``
     - 1
     - FLL
     - DLL, ``dll_k1``
     - held
   * - ``MODE_FLL``
     - 2
     - FLL
     - DLL
     - held
   * - ``MODE_PLL``
     - 3
     - PLL and FLL
     - DLL, ``dll_k1``
     - (single-lobe)
   * - ``MODE_SUBCARRIER``
     - 4
     - PLL and FLL
     - DLL, ``dll_k2``
     - SDLL and side-peak check
   * - ``MODE_COAST``
     - 5
     - held, aiding applied
     - held
     - held

The tracking mode ``T`` of a channel is ``MODE_SUBCARRIER`` for a split-lobe
set (``split`` = 1) and ``MODE_PLL`` otherwise. A start leaves every channel
in code-only mode. The combiner combines the lobes of a split-lobe dump in
power in ``MODE_CODE_ONLY``, ``MODE_FLL`` and ``MODE_OPEN``, and coherently
at ``sc_offset`` in every other mode. ``code_disc`` is the envelope
discriminator in every mode.

Null updates
~~~~~~~~~~~~

A discriminator set gets a null update, which carries the dump's ``ctl``
unchanged and leaves the state unchanged, in these cases, checked in order:

1. the channel has had no start initialization since reset, or the set's
   ``gen`` differs from the state's ``gen`` (a stale dump);
2. ``null_disc`` is 1;
3. ``loop_closed`` is 0. The update then carries mode ``MODE_OPEN``.

Every update carries the set's channel and generation and has ``write`` set,
so the scheduler clears the channel's update-pending flag. A stale update is
dropped by the scheduler.

Closed update
~~~~~~~~~~~~~

Every other set gets a closed update. It uses the set's ``e_p = pll_disc``,
``e_f = fll_disc``, ``e_c = code_disc``, ``e_s = sc_disc``,
``e_x = sp_disc``, ``code_lock``, ``phase_lock`` and ``split``, the dump's
``ctl.sc_offset`` as ``sc``, the channel's ``aid_valid`` (``V``),
``monitor`` and ``AID_RATE`` (``A``), the global registers and the channel's
state ``M = mode``. Every sum is formed exactly before it is clamped, and
``sat32`` and ``sat48`` clamp to the signed range of their width.

1. Aiding monitor. ``on = V and not aid_on``, ``off = aid_on and not V``
   and ``jump = V and aid_on and |A - aid_prev| > aid_limit``. The
   integrators entering the update are ``a0 = 0`` and ``w0 = 0`` on a
   jump, ``a0 = a`` and ``w0 = sat48(w - A * 2^16)`` when aiding switches
   on, ``a0 = a`` and ``w0 = sat48(w + aid_prev * 2^16)`` when it switches
   off, and ``a0 = a``, ``w0 = w`` otherwise. The average entering the
   update, ``v0``, is formed from ``w_avg`` in the same way (0 on a jump).

2. Mode decision. The mode ``C`` that the update runs in is, with the
   monitor off, ``MODE_CODE_ONLY`` if the set is split-lobe and
   ``M = MODE_CODE_ONLY``, and ``T`` otherwise. With the monitor on it is
   taken from this table:

   .. list-table::
      :header-rows: 1

      * - ``M``
        - ``code_lock`` = 0
        - ``code_lock`` = 1, ``phase_lock`` = 0
        - both 1
      * - ``MODE_CODE_ONLY``
        - ``MODE_CODE_ONLY``
        - ``MODE_CODE_ONLY``
        - ``MODE_CODE_ONLY``
      * - ``MODE_PLL``, ``MODE_SUBCARRIER``, ``count < pll_grace``
        - ``T``
        - ``T``
        - ``T``
      * - ``MODE_PLL``, ``MODE_SUBCARRIER``, ``count >= pll_grace``
        - ``MODE_COAST``
        - ``MODE_FLL``
        - ``T``
      * - ``MODE_FLL``
        - ``MODE_COAST``
        - ``MODE_FLL``
        - ``MODE_FLL``
      * - ``MODE_COAST``
        - ``MODE_COAST``
        - ``MODE_FLL``
        - ``MODE_FLL``

   The lock indicators lag the loop. The phase lock indicator is filtered,
   the code lock changes only when a C/N0 block closes, and the phase lock
   indicator of a split-lobe channel changes its operands when the channel
   changes between the envelope and the coherent form. A channel that has
   just entered its tracking mode therefore keeps it for ``pll_grace`` dumps
   whatever the indicators show. Lock is lost when
   ``M`` is ``MODE_PLL`` or ``MODE_SUBCARRIER`` and ``C`` is ``MODE_FLL``
   or ``MODE_COAST``, or when ``M = MODE_FLL`` and ``C = MODE_COAST``. The
   counter entering the update is ``n0 = count`` if ``C = M`` and 0
   otherwise.

   When a coast begins (``C = MODE_COAST`` and ``M`` is not
   ``MODE_COAST``), ``w0`` is replaced by ``v0``. Code lock is lost only
   when a short C/N0 block closes, up to 32 dumps after the signal, and
   the carrier discriminators of those dumps are noise that moves ``w`` by
   several hertz. The average holds little of them, so the coast starts
   near the frequency tracked before the loss. Under a constant Doppler
   rate the average lags ``w`` by the change over 63 dumps.

3. Carrier loop. ``P(G)`` is ``g(G, e_p)`` when ``C = T`` and there is no
   jump, else 0. ``F(G)`` is ``g(G, e_f)`` when ``C`` is not
   ``MODE_COAST`` and there is no jump, else 0. Then

   * ``a' = sat48(a0 + P(pll_k3) + F(fll_k2))``
   * ``w' = sat48(w0 + h + P(pll_k2) + F(fll_k1))``, with ``h = 0`` in
     ``MODE_COAST`` and ``h = a'`` otherwise
   * ``res = sat32((w' + P(pll_k1) + 2^15) >> 16)``
   * ``f = sat32(A + res)`` when ``V`` = 1, else ``f = res``, the carrier
     rate

   In ``MODE_COAST`` therefore ``a' = a0`` and ``w' = w0``.

4. Code loop. ``D = dll_k2`` for a split-lobe set with ``C`` other than
   ``MODE_CODE_ONLY``, else ``D = dll_k1``. The DLL term is
   ``d = g(D, e_c)``, or 0 in ``MODE_COAST``.
   ``aid = (f * carrier_to_code + 2^31) >> 32`` with ``f`` signed and
   ``carrier_to_code`` unsigned, formed from the exact 64-bit product, and
   the code rate is
   ``r = min(2^30 + 2^16, max(0, code_rate_nominal + aid + d))``. The
   limit lies 61 ppm above one chip per four samples, so an E5 sideband
   channel (four samples a chip at zero Doppler) can follow positive code
   Doppler.

5. Subcarrier loop and side-peak check, only for a split-lobe set with
   ``C = MODE_SUBCARRIER``; otherwise ``s = sc``. With
   ``H = sc_half_period * 2^16`` and ``Q = sc_half_period * 2^15``:

   * ``s1 = sat32(sc + g(sdll_k1, e_s))``
   * the code estimate is trusted when ``sp_threshold`` is 0 or
     ``|e_x| <= sp_threshold``;
   * if ``sc_half_period`` is 0 or the code estimate is not trusted,
     ``s = s1`` and there is no event;
   * else if ``s1 > Q``, ``s = s1 - H``, an event;
   * else if ``s1 < -Q``, ``s = s1 + H``, an event;
   * else ``s = s1``.

   ``sc`` is measured from the lock point that the combiner sets with
   ``lobe_phase``, so ``|sc| > Q`` means the SDLL has moved more than a
   quarter subcarrier period from the code estimate toward a side peak, and
   the step returns it by half a period toward the code estimate. The code
   NCO follows the envelope discriminator, and ``sp_disc`` (very-early minus
   very-late power about the prompt) shows whether the envelope is centred
   on the prompt, so a large ``|sp_disc|`` defers the check. An event adds
   one to ``sp_events`` and ``sp_steps`` (each saturating) and to
   ``sp_total``.

6. Mode counters and the next mode ``N``, by ``C``:

   * ``MODE_CODE_ONLY``: ``cf1 = cf + ((e_c - cf) >> 4)`` if ``cf_valid``,
     else ``cf1 = e_c``. ``n1 = min(65535, n0 + 1)`` if
     ``|cf1| < settle_threshold``, else ``n1 = 0``. The channel settles
     when ``|cf1| < settle_threshold``, ``n1 >= settle_dumps`` and, with the
     monitor on, ``code_lock`` is 1, so a channel that timed out on noise
     stays in code-only mode until the signal returns: then
     ``N = T``, ``count = 0``, ``cf_valid = 0``, ``sp_events = 0``, and a
     split-lobe set's update carries ``sc_offset = 0``. Otherwise
     ``N = MODE_CODE_ONLY``, ``count = n1``, ``cf = cf1`` and
     ``cf_valid = 1``.
   * ``T``: ``N = T`` and ``count = min(65535, n0 + 1)``, except that a
     side-peak event that brings ``sp_events`` to ``sp_limit`` (``sp_limit``
     not 0) gives ``N = MODE_CODE_ONLY``, ``count = 0`` and
     ``cf_valid = 0``, with the stepped ``s`` carried.
   * ``MODE_FLL``: ``n1 = min(65535, n0 + 1)`` if
     ``|e_f| <= flock_threshold``, else ``n1 = 0``. When
     ``|e_f| <= flock_threshold`` and ``n1 >= flock_dumps``, ``N = T`` and
     ``count = 0``, else ``N = MODE_FLL`` and ``count = n1``.
   * ``MODE_COAST``: ``n1 = min(65535, n0 + 1)``. When ``coast_timeout`` is
     not 0 and ``n1 >= coast_timeout``, the coast has timed out:
     ``N = MODE_CODE_ONLY``, ``count = 0``, ``cf_valid = 0`` and
     ``coast_total`` advances. Otherwise ``N = MODE_COAST`` and
     ``count = n1``.

   Fields not named keep their values.

7. The state becomes ``a = a'``, ``w = w'``,
   ``w_avg = v0 + ((w' - v0) >> k)``, ``mode = N``, ``aid_on = V`` and,
   when ``V`` = 1, ``aid_prev = A``. The weight ``k`` is 0 when
   ``C = MODE_CODE_ONLY``, ``min(6, floor(log2(min(65535, n0 + 1))))``
   when ``C = T``, and 6 otherwise, so a channel that entered its tracking
   mode a few dumps ago averages over those dumps alone. In a coast
   ``w_avg`` equals ``w``. The update carries
   ``carr_rate = f``, ``code_rate = r``, ``sc_offset = s`` (or 0 at
   settling), mode ``N``, and the dump's ``sync_toggle``, ``epoch_delta``
   and ``sec_delta`` unchanged.

The fine delay of a split-lobe channel is the code phase plus
``sc_offset``. The measurement latch reports it, and the code jitter of a
split-lobe channel is measured on it.

A single-lobe channel with the monitor off and aiding off runs every closed
update in ``MODE_PLL`` from its first one, with ``sc_offset`` passed through.

Interrupts
~~~~~~~~~~

``irq_lock`` pulses in the cycle in which an update that lost lock is
accepted by the update port, and ``irq_coast_timeout`` in the cycle in which
an update whose coast timed out is accepted.

Start initialization
~~~~~~~~~~~~~~~~~~~~

A start initialization for channel ``ch`` with generation ``gen``, carrier
rate ``f0`` and code rate ``r0`` sets ``a = 0``, ``w = w_avg = f0 * 2^16``, the
state's ``gen``, ``mode = MODE_CODE_ONLY``, and ``aid_on``, ``aid_prev``,
``cf``, ``cf_valid``, ``count``, ``sp_events`` and ``sp_steps`` to 0. It
clears the combiner's state of the channel (previous prompt invalid, filters
and sequence restarted), and writes an update with generation ``gen``
carrying ``carr_rate = f0``, ``code_rate = r0``, ``sc_offset = 0``, mode
``MODE_CODE_ONLY``, ``sync_toggle = 0`` and zero deltas. Aiding that is
valid at the first closed update switches on there, which moves the aiding
rate out of ``w``.

Order and timing
~~~~~~~~~~~~~~~~

Requests are handled one at a time, and updates leave in the order in which
their requests were taken. When both a start initialization and a
discriminator set wait, the start initialization is taken first. The update
is offered 2 cycles after a start initialization is taken, 3 cycles after a
discriminator set that gets a null update and 19 cycles after one that gets a
closed update. The next request can be taken in the cycle after the update
port accepts, so the loop answers one dump per 20 cycles. No discriminator
set is taken while an AID_RATE write with some strobes low is between its
read and its write.

The combiner takes at most one dump per 4 cycles and offers a dump's
discriminator set 63 cycles after taking it. A dump therefore reaches its
written update within 8,184 cycles of the lane offering it, with a wide
margin. The worst case is a dump from every lane at once. Each lane offers at
most one dump per job of at least 256 cycles, and the last of ``LANES``
simultaneous dumps is answered within ``65 + 20 * LANES`` cycles (225 for
eight lanes) when the record port and the update port accept at once. The
synchronization unit between the update port and the scheduler passes each
update on 4 cycles later, or 8 for a set of a secondary-code search whose two
reads of the secondary memory are taken when presented, and takes one update
at a time. The last update is therefore written within ``73 + 20 * LANES``
cycles (233), plus any cycles in which the secondary memory holds off the
search's reads. That is less than a job, so no queue carries over from one
burst to the next.

Where requests meet
~~~~~~~~~~~~~~~~~~~

The register port takes no access in a cycle in which the loop takes a
discriminator set, and a LOOP_STATUS read waits for a cycle in which the
loop does not use its state RAM. An access is answered one cycle after it is
taken, or two cycles for an AID_RATE write with some strobes low.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - AID_RATE or AID_CTL write and a discriminator set of the channel
       taken in the same cycle
     - the write is taken in a later cycle, so the update uses the old
       value and the next update the new one
   * - global register write while an update is in progress
     - the update keeps the values sampled when its set was taken
   * - LOOP_EVENTS write and a side-peak step or coast timeout in the same
       cycle
     - the counters are cleared and the event is then counted
   * - LOOP_STATUS read and an update of the channel
     - the read returns the state either wholly before or wholly after the
       update's state write

Reset
~~~~~

A core reset abandons the request in progress, clears every register to its
reset value and forgets every start initialization, so each channel's dumps
get null updates until its next start. No request or register access is
taken and no update or answer is offered while ``rst_n`` is low.
