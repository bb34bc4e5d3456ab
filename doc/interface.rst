Rebec-GNSS interface specification
==================================

Rebec-GNSS is a dual-band GNSS correlator baseband with 48 L1/E1 and 32 L5/E5
channels in its full build. Samples from the two front-end bands are written
into one ring buffer per band. A channel is a context record. The scheduler
hands a channel's context and one 1,024-sample chunk at a time to one of the
correlator lanes, which returns the updated context and, when an integration
boundary falls inside the chunk, a dump. Dumps pass through the combiner and
the loop unit, which write new NCO words into the context before the channel's
next chunk is dispatched, and leave the block as dump records written by DMA
into host memory.

This document specifies everything seen at the ports and registers. The
arithmetic that a reference model needs is given bit-exactly. Sections
specific to one unit follow the common sections.

Builds and parameters
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
     - Meaning
   * - ``LANES``
     - 8
     - 2
     - correlator lanes
   * - ``L1_CHANNELS``
     - 48
     - 4
     - channels on the L1/E1 band, numbered from 0
   * - ``E5_CHANNELS``
     - 32
     - 4
     - channels on the L5/E5 band, numbered from ``L1_CHANNELS``
   * - ``DEC_MEM_WORDS``
     - 2,048
     - 256
     - decoder symbol memory words (the decoder's ``MEM_WORDS``)
   * - ``DEC_JOBS``
     - 128
     - 16
     - decoder job queue entries (the decoder's ``JOBS``)

The full build is ``rb_top`` with default parameters. The layout build is
``rb_top_layout``, which sets the reduced parameters and has the same ports.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``fe_clk``
     - in
     - front-end sample clock, 81.84 MHz
   * - ``fe_rst_n``
     - in
     - front-end reset, active low, asynchronous at the pin
   * - ``core_clk``
     - in
     - core clock, 409.2 MHz
   * - ``core_rst_n``
     - in
     - core reset, active low, asynchronous at the pin; also the reset of
       both AXI interfaces

The clocks are asynchronous to each other. Each reset pin is synchronized
into its own domain, and the logic uses it as a synchronous reset. The
synchronized reset falls at the second rising edge of the domain's clock
after the pin falls and rises at the fourth rising edge after the pin rises,
in both domains. A reset must be held for at least four cycles of its clock.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Clock
     - Description
   * - ``l1_valid``
     - 1
     - in
     - fe
     - an L1/E1 sample is present
   * - ``l1_i``, ``l1_q``
     - 4, 4
     - in
     - fe
     - L1/E1 sample, two's complement codes
   * - ``e5_valid``
     - 1
     - in
     - fe
     - an L5/E5 sample is present
   * - ``e5_i``, ``e5_q``
     - 4, 4
     - in
     - fe
     - L5/E5 sample
   * - ``e5_sb``
     - 1
     - in
     - fe
     - in sideband mode, 0 for the lower (E5a, E5L) path and 1 for the
       upper (E5b, E5U) path; ignored in full-band mode
   * - ``agc_l1_gain``
     - 8
     - out
     - fe
     - AGC gain word of the L1 RF path
   * - ``agc_e5a_gain``
     - 8
     - out
     - fe
     - AGC gain word of the E5 RF path in full-band mode, of the E5a path
       in sideband mode
   * - ``agc_e5b_gain``
     - 8
     - out
     - fe
     - AGC gain word of the E5b path in sideband mode
   * - ``pps_out``
     - 1
     - out
     - fe
     - pulse per second
   * - ``time_mark``
     - 1
     - in
     - async
     - time-mark input, synchronized into fe_clk
   * - ``s_axil_*``
     - 
     - 
     - core
     - AXI4-Lite slave, 20-bit byte address, 32-bit data
   * - ``m_axi_*``
     - 
     - 
     - core
     - AXI4 write master, 40-bit address, 128-bit data, 4-bit ID
   * - ``irq``
     - 1
     - out
     - core
     - interrupt, level, high while an enabled cause is pending

The AXI4-Lite slave has the signals ``awaddr``, ``awprot``, ``awvalid``,
``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``,
``bvalid``, ``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``,
``rdata``, ``rresp``, ``rvalid`` and ``rready``. The AXI4 master has the
write channels only: ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``,
``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid`` and
``bready``.

Samples and streams
-------------------

A sample is a 4-bit two's complement code ``c`` for each of I and Q. Its level
is ``2c + 1``, so the levels are the odd integers from -15 to +15 and carry no
DC bias. The ring stores samples in the same format. A 256-bit ring word holds
32 samples, sample ``k`` in bits ``8k+7`` to ``8k`` with I in the low nibble.

.. list-table::
   :header-rows: 1

   * - Stream
     - Source
     - Rate
     - Ring depth
   * - L1
     - ``l1_*``
     - 40.92 Msps
     - 16,384 samples
   * - E5
     - ``e5_*`` in full-band mode
     - 81.84 Msps
     - 16,384 samples
   * - E5L
     - ``e5_*`` with ``e5_sb`` = 0 in sideband mode
     - 40.92 Msps
     - 8,192 samples
   * - E5U
     - ``e5_*`` with ``e5_sb`` = 1 in sideband mode
     - 40.92 Msps
     - 8,192 samples

The L1 port accepts at most one sample per fe_clk cycle and normally carries
one every second cycle. In full-band mode the E5 port carries one sample every
cycle. In sideband mode it carries the two RF paths on alternate cycles, each
marked by ``e5_sb``. The E5 mode is a register setting and changes only while
no E5 channel is active and no E5 snapshot runs. A change restarts the E5
stream.

Every stream counts its samples from 0 at its start, which is a front-end
reset, an E5 mode change, or a gap in the samples that cross into the core.
Sample ``n`` of a stream is its ``n``-th sample since that start. A chunk is
1,024 consecutive samples starting at a multiple of 1,024, and chunk ``k``
holds samples ``1024k`` to ``1024k + 1023``. Every channel of a band shares
the chunk grid of its stream.

Receiver time is the count of fe_clk cycles since the end of the front-end
reset (the tick). Each stream records the tick of its sample 0 (its origin).
For L1, E5L and E5U a sample lasts two ticks, for E5 one tick.

A chunk's deadline is the moment the stream has written 75% of its ring depth
past the chunk's first sample, that is sample ``1024k + 12288`` for L1 and E5
and ``1024k + 6144`` for E5L and E5U. A chunk whose last ring read comes after
its deadline is late. A chunk overwritten before its last read is lost, and
its overwritten words read as zero. The scheduler dispatches each chunk
against its deadline less one worst-case job of 544 core cycles.

Channels
--------

A channel belongs to the band given by its number. A channel is single-lobe
(BPSK or direct BOC) or split-lobe (BOC or AltBOC tracked as two BPSK lobe
streams). Its configuration is written into shadow registers and takes effect
through a commit at a chunk boundary. A commit must not lower a running
channel's ``int_len`` or change the length of a secondary code that the
channel uses, because the lane counts epochs and secondary chips up to the
new value and would run on to the wrap of the field (up to 255 epochs
without a dump). Software stops the channel first. A start names the chunk at which the
channel begins and the NCO state at that chunk's first sample. A stop takes
effect at the next chunk boundary.

Which stream each lobe pass reads:

.. list-table::
   :header-rows: 1

   * - Band and mode
     - Single-lobe channel
     - Split-lobe channel, lobe 0
     - Split-lobe channel, lobe 1
   * - L1
     - L1
     - L1
     - L1
   * - E5, full band
     - E5
     - E5
     - E5
   * - E5, sideband
     - E5L if ``sideband_sel`` = 0, else E5U
     - E5L
     - E5U

Lobe 0 is the lower lobe (at minus the subcarrier frequency) and lobe 1 the
upper lobe. A single-lobe channel's sums are reported as lobe 0, and its
lobe 1 sums are zero.

Channel configuration
~~~~~~~~~~~~~~~~~~~~~

The configuration is the packed structure ``chan_cfg_t``. Register ``CFGk``
of a channel holds bits ``32k+31`` to ``32k``, and no field crosses a
register. Registers ``CFG0`` to ``CFG7`` configure the lane and code
generation and are listed here. ``CFG8`` to ``CFG15`` configure the combiner
and the loop and are listed in their sections. Bits not listed are reserved,
written as zero and read back as written.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - CFG0
     - 0
     - ``split``
     - two lobe passes per chunk
   * - CFG0
     - 1
     - ``sideband_sel``
     - single-lobe E5 channel in sideband mode reads E5U
   * - CFG0
     - 2
     - ``altboc``
     - AltBOC channel (E-L spacing limit applies)
   * - CFG0
     - 3
     - ``data_en``
     - the data prompt tap correlates the data code
   * - CFG0
     - 7:4
     - ``sym_per_chip``
     - replica symbols per chip: 1 for BPSK, ``2m/n`` for direct BOC(m,n)
   * - CFG0
     - 15:8
     - ``int_len``
     - primary code epochs per integration, 1 to 255
   * - CFG0
     - 29:16
     - ``code_len``
     - primary code length ``L`` in chips, 511 to 16,383
   * - CFG1
     - 11:0
     - ``el_off``
     - early and late tap offset from prompt, unit 2^-10 chip
   * - CFG1
     - 15:12
     - ``bit_win``
     - histogram win count (synchronization unit)
   * - CFG1
     - 27:16
     - ``vel_off``
     - very-early and very-late tap offset from prompt, unit 2^-10 chip
   * - CFG1
     - 31:28
     - ``sec_win``
     - secondary search window in units of 16 dumps (synchronization unit)
   * - CFG2
     - 15:0
     - ``lobe_ratio``
     - subcarrier frequency over chip rate, unsigned, 11 fraction bits
       (1.5 for AltBOC(15,10) is 3072)
   * - CFG2
     - 21:16
     - ``pilot_slot0``
     - code slot of lobe 0's pilot code (the single-lobe channel's code)
   * - CFG2
     - 29:24
     - ``pilot_slot1``
     - code slot of lobe 1's pilot code
   * - CFG3
     - 5:0
     - ``data_slot0``
     - code slot of lobe 0's data code
   * - CFG3
     - 13:8
     - ``data_slot1``
     - code slot of lobe 1's data code
   * - CFG3
     - 15:14
     - ``sym.mode``
     - symbol source, 0 off, 1 histogram, 2 secondary lock (synchronization
       unit)
   * - CFG3
     - 20:16
     - ``sym.len0``
     - symbol length ``N0`` of stream 0 in epochs, 0 for 32
       (synchronization unit)
   * - CFG3
     - 21
     - ``sym.lobes``
     - the lobes of a split channel carry separate messages
       (synchronization unit)
   * - CFG3
     - 22
     - ``sym.out``
     - symbol records are written (synchronization unit)
   * - CFG3
     - 23
     - ``sym.sec_search``
     - code 0's secondary phase is searched (synchronization unit)
   * - CFG3
     - 28:24
     - ``sym.len1``
     - symbol length ``N1`` of stream 1 in epochs, 0 for 32
       (synchronization unit)
   * - CFG3
     - 29
     - ``sym.quad``
     - the data values are the quadrature part of the data prompt
       (combiner, symbol values)
   * - CFG4 to CFG7
     - 10:0
     - ``sec[j].base``
     - first bit of code ``j``'s secondary code in the channel's secondary
       memory
   * - CFG4 to CFG7
     - 15:11
     - ``sec[j].offset``
     - epochs by which code ``j``'s secondary index leads code 0's
       (synchronization unit, codes that follow)
   * - CFG4 to CFG7
     - 27:16
     - ``sec[j].len``
     - secondary code length in chips, 0 for none
   * - CFG4 to CFG7
     - 31
     - ``sec[j].follow``
     - code ``j`` takes its secondary index from code 0 at every move

Code ``j`` is 0 for lobe 0's pilot, 1 for lobe 0's data, 2 for lobe 1's pilot
and 3 for lobe 1's data, in registers CFG4, CFG5, CFG6 and CFG7.

A channel's pilot and data slots must have a ``length`` equal to ``code_len``.
Other lengths give unspecified sums.

Lane arithmetic
---------------

This section defines the dump sums and the state written back after every
chunk. Everything is modulo the width given. ``>>`` is an arithmetic shift of
a non-negative value, so it truncates. Lobe passes of a split channel use the
same starting state, and the state advances once per chunk.

NCO state
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Meaning
   * - ``theta``
     - 32
     - carrier phase at the chunk's first sample, unit 2^-32 cycle
   * - ``cycles``
     - 32
     - whole carrier cycles; ``cycles:theta`` is a 64-bit phase
   * - ``idx``, ``frac``
     - 14, 32
     - prompt code phase ``P = idx * 2^32 + frac``, ``0 <= P < L * 2^32``
   * - ``epoch``
     - 8
     - completed primary epochs in the current integration,
       ``0 <= epoch < int_len``
   * - ``sec_idx[j]``
     - 11
     - index of the prompt's current epoch in code ``j``'s secondary code
   * - ``f``
     - 32 signed
     - carrier rate, unit 2^-32 cycle per sample (loop-owned)
   * - ``r``
     - 32 unsigned
     - code rate, unit 2^-32 chip per sample, at most 2^30 + 2^16
       (loop-owned)

Per sample
~~~~~~~~~~

For sample ``n`` of the chunk, ``0 <= n < 1024``:

* carrier phase ``theta(n) = theta + n * f`` (mod 2^32);
* prompt code phase ``P(n) = P + n * r``, reduced by ``L * 2^32`` once it
  reaches that value. The first ``n`` from 0 to 1,024 at which the reduction
  happens is the chunk's epoch wrap ``n_w``, where ``n`` = 1,024 stands for
  the written-back phase. Because a code has at least 511 chips and the rate
  is at most 1 + 2^-14 chips per four samples, a chunk has at most one wrap;
* tap phase ``T_t(n) = P(n) + d_t``, with ``d_VE = vel_off * 2^22``,
  ``d_E = el_off * 2^22``, ``d_P = d_DP = 0``, ``d_L = -el_off * 2^22`` and
  ``d_VL = -vel_off * 2^22``. A tap phase at or above ``L * 2^32`` lies in the
  next epoch and is reduced by ``L * 2^32``. A negative tap phase lies in the
  previous epoch and is increased by ``L * 2^32``. The tap's chip index is
  ``T_t >> 32`` and its chip fraction ``T_t mod 2^32``;
* replica of tap ``t``: ``code(idx_t) * sub(frac_t) * sec_t``. ``code(i)`` is
  +1 for a code bit 0 and -1 for a code bit 1 (see code generation), from the
  pass's pilot code for VE, E, P, L and VL and from its data code for DP.
  ``sub`` is +1 when ``sym_per_chip`` is 1. Otherwise
  ``s = ((frac_t >> 24) * sym_per_chip) >> 8`` and ``sub`` is +1 for even
  ``s`` and -1 for odd ``s`` (a sine-phased subcarrier). ``sec_t`` is the
  secondary chip of the epoch that the tap's phase lies in, of the pass's
  pilot secondary code for the pilot taps and of its data secondary code for
  DP: index ``sec_idx`` for the current epoch, ``sec_idx - 1`` for the
  previous one and ``sec_idx + 1`` for the next one, wrapped into
  ``[0, len)``, and +1 when ``len`` is 0. The DP replica is zero when
  ``data_en`` is 0;
* lobe phase ``lambda(n) = lambda0 + n * lambda_r`` (mod 2^32), where
  ``lambda0 = ((lobe_ratio * idx) << 21) + ((lobe_ratio * frac) >> 11)``
  (mod 2^32) with ``idx`` and ``frac`` the chunk's starting code phase, and
  ``lambda_r = (lobe_ratio * r) >> 11``;
* stream offset phase ``omega(n) = omega0 + n * (R >> 16)`` (mod 2^32), where
  ``R`` is the 48-bit IF offset rate of the pass's stream (register
  ``IF_RATE``, unit 2^-48 cycle per sample) and
  ``omega0 = ((k * 1024 * R) mod 2^48) >> 16`` for chunk ``k``. The offset
  phase therefore depends on receiver time only, never on when a channel
  started;
* wipeoff phase ``phi(n) = theta(n) + omega(n)`` for a single-lobe channel,
  ``phi(n) = theta(n) - lambda(n) + omega(n)`` for lobe 0 and
  ``phi(n) = theta(n) + lambda(n) + omega(n)`` for lobe 1 of a split
  channel (mod 2^32);
* table index ``m = phi(n) >> 26``, ``C = round(31 * cos(2 * pi * (m + 0.5) / 64))``
  and ``S = round(31 * sin(2 * pi * (m + 0.5) / 64))``, rounded to nearest;
* wiped sample ``I' = I * C + Q * S`` and ``Q' = Q * C - I * S``, where ``I``
  and ``Q`` are the sample's levels;
* products ``I' * replica`` and ``Q' * replica`` are added into the tap's
  chunk sums.

Epochs and integration boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the epoch wrap ``n_w`` the epoch count advances, and every ``sec_idx[j]``
advances by one, wrapping to 0 at ``sec[j].len`` (it stays 0 when the length
is 0). If the advanced epoch count equals ``int_len``, it becomes 0 and
``n_w`` is an integration boundary ``n_b``. Samples before ``n_b`` belong to
the old integration and samples from ``n_b`` on to the new one, in every tap
alike. A wrap at ``n_w`` = 1,024 belongs to this chunk: every sample is
``pre``, the new sums are zero, and a boundary there is reported as sample 0
of the next chunk. Tap phases, and therefore the epoch of each tap's secondary chip, are
computed from the prompt phase of the same sample, so for samples before the
wrap ``sec_idx`` is the old index and from the wrap on the new one.

Sums
~~~~

Per tap, lobe and component the lane forms the sum of the products over the
chunk's samples before the boundary (``pre``) and from it on (``post``); with
no boundary, all samples are ``pre``. Each integration sum ``S`` from the
context is then updated as follows:

* no boundary: ``S = sat32(S + pre)``;
* boundary: the dump carries ``sat32(S + pre)`` and the new ``S = post``.

``sat32`` clamps to the signed 32-bit range. A lobe's saturation flag is set
when any of its sums clamped during the integration and travels with the dump.
The overrun flag is set when any ring word read for the integration was
overwritten. Both flags clear at the start of a new integration.

State written back
~~~~~~~~~~~~~~~~~~

After the chunk ``cycles:theta`` has advanced by ``1024 * f`` (sign-extended
to 64 bits), ``P`` by ``1024 * r`` reduced as above, and ``epoch``,
``sec_idx``, the sums and the flags as described. For LFSR codes the lane
also writes back the register states that output chip ``(idx - 2) mod L`` of
each code, where ``idx`` is the new prompt chip index. The states of a RAM
code, and of a data code with ``data_en`` at 0, are written back as zero.

Epoch and secondary-code alignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After bit or secondary-code synchronization the epoch count and secondary
indices of a running channel can be moved without a stop. The loop-owned
state carries a toggle, an epoch delta and a delta for each secondary index.
At the start of a chunk whose loop-owned toggle differs from the toggle in
the channel's dynamic state, the lane first sets
``epoch = (epoch + epoch_delta)`` wrapped into ``[0, int_len)`` and
``sec_idx[j] = sec_idx[j] + sec_delta[j]`` wrapped into ``[0, sec[j].len)``,
then sets ``sec_idx[j] = (sec_idx[0] + sec[j].offset) mod sec[j].len`` for
every code ``j`` of 1 to 3 with ``sec[j].follow`` set and a length other than
0, in place of its delta. It discards the partial sums with their saturation
and overrun flags, copies the toggle, and marks the next dump
``sync_applied``. The deltas are two's complement (8 bits for the epoch, 12
bits for each secondary index), and each delta's magnitude must be less than
its modulus.

Code generation
---------------

A code slot (``code_slot_t``) describes one primary code. ``code(i)`` for chip
``0 <= i < length`` is defined as follows.

* RAM code (``source`` = 0): bit ``ram_base + i`` of the code RAM. Code RAM bit
  ``a`` is bit ``a mod 32`` of the 32-bit code RAM window register at byte
  offset ``4 * (a >> 5)``.
* LFSR code (``source`` = 1): two Fibonacci registers A and B of
  ``lfsr_len_a`` and ``lfsr_len_b`` stages (1 to 14). One step of A is
  ``A = ((A << 1) | parity(A & taps_a)) & (2^lfsr_len_a - 1)``, likewise B.
  Chip ``i`` is ``parity(A_i & out_a) xor parity(B_i & out_b)``, where ``B_i``
  is B after ``i`` steps from ``init_b`` and ``A_i`` is A after ``i mod S``
  steps from ``init_a``, with ``S = short_len_a`` when that is non-zero (a
  short-cycled register) and ``S`` unbounded otherwise. Both registers restart
  from their initial states at every epoch.

The secondary memory holds 2,048 bits per channel. Bit ``j`` of channel ``c``
is bit ``j mod 32`` of the window register at byte offset ``0x100 * c +
4 * (j >> 5)`` of the secondary window. Code ``j``'s secondary chip ``x`` is
bit ``sec[j].base + x``, and +1 stands for bit 0 as for primary codes.

Records
-------

Records leave through the DMA master into five host rings (dump, measurement,
symbol, acquisition, decoded frame) as whole multiples of 16-byte beats. Bits 63:0 of every
record's first beat are its header.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``rec_type``
     - 1 dump, 2 measurement, 3 symbol, 4 acquisition, 5 decoded frame
   * - 7:4
     - 
     - zero
   * - 14:8
     - ``ch``
     - channel
   * - 15
     - 
     - zero
   * - 17:16
     - ``gen``
     - the channel's generation when the record's data was formed
   * - 21:18
     - ``length_beats``
     - record length in beats
   * - 37:22
     - ``seq``
     - per-channel sequence number of the record type, from 0 after each
       start (for decoded frames, from 0 after each reset)
   * - 55:38
     - 
     - zero
   * - 63:56
     - ``flags``
     - record type specific

The dump record's remaining fields are given in the combiner section, and
the decoded-frame record's in the decoder section. A channel's records of
one type are written in ``seq`` order, and a gap in ``seq`` means a record
was dropped and counted.

Registers
---------

Addresses are byte offsets on the AXI4-Lite port. All registers are 32 bits
wide. An access to an unmapped address is answered SLVERR.

.. list-table::
   :header-rows: 1

   * - Range
     - Contents
   * - ``0x00000`` to ``0x00FFF``
     - global registers: identification, control, E5 mode, stream IF
       rates, counters, interrupts, host DMA rings
   * - ``0x01000`` to ``0x01FFF``
     - intake conditioning registers (intake section)
   * - ``0x02000`` to ``0x02FFF``
     - measurement, PPS and time-mark registers (measurement section)
   * - ``0x03000`` to ``0x03FFF``
     - acquisition registers (acquisition section)
   * - ``0x04000`` to ``0x04FFF``
     - combiner registers (combiner section)
   * - ``0x05000`` to ``0x05FFF``
     - global loop registers (loop section)
   * - ``0x06000`` to ``0x06FFF``
     - decoder registers (decoder section)
   * - ``0x10000`` to ``0x17FFF``
     - channel blocks, channel ``c`` at ``0x10000 + 0x100 * c``: shadow
       configuration, commit, start, stop, status, start parameters, and
       at offsets ``0xC0`` to ``0xFF`` the channel's aiding and loop
       registers (loop section)
   * - ``0x20000`` to ``0x3FFFF``
     - code RAM window, 1 Mbit
   * - ``0x40000`` to ``0x47FFF``
     - secondary memory window, 2,048 bits per channel
   * - ``0x48000`` to ``0x487FF``
     - code slot descriptors, 32 bytes per slot
   * - ``0x50000`` to ``0x57FFF``
     - decoder code memory, one 32-bit register per entry (decoder section)

The registers of the first and the channel ranges are listed in the host
section. The host holds no state for the unit ranges. It passes each access
in them to the unit that owns the range over that unit's register bus
(``rb_reg_if``), one access at a time, and answers the AXI4-Lite access when
the unit answers. A unit answers an offset it does not map with an error,
which the host returns as SLVERR. The unit sees the word address of the
access: the byte offset within its range divided by four, for the loop's
channel registers ``0x8000 + 16 * c + (offset - 0xC0) / 4``, and for the
decoder code memory ``0x8000 + (offset - 0x50000) / 4``. Unit registers
reset with the core.

Where requests meet
-------------------

The table gives the outcome wherever two requests can meet on one address or
resource. The unit sections give the detail.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - commit while the channel's chunk is in a lane
     - the commit is captured at the COMMIT write and applied after the
       chunk's writeback, before the next dispatch; the chunk in flight
       finishes with the old configuration
   * - shadow write while a commit of the channel is pending
     - refused with SLVERR, the shadow is unchanged
   * - host code RAM or secondary memory write versus a lane's read
     - the lane's read of a word is served either wholly before or wholly
       after the write; the order is free, and software changes a code only
       while no active channel uses it
   * - host aiding write in the same cycle as a loop update of the channel
     - the update uses the old value and the next update the new one
   * - measurement epoch on a dump boundary
     - the measurement belongs to the new integration
   * - software read index write versus a DMA write to the same ring
     - the DMA sees the new read index from the next burst on; a ring is
       full when one more record would make the write index equal the read
       index
   * - start or stop with a dump of the channel in flight
     - the generation advances at the start or stop, and the update that
       answers the old dump is dropped as stale, clearing only its pending
       flag; a start waits until that update has been dropped
   * - NCO update and lane writeback of the same channel
     - they write different context words, so both take effect; the
       update applies from the first sample of the chunk after the one
       containing the boundary

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``core_rst_n`` alone
     - every core register and channel returns to its reset state, the
       rings and record FIFOs empty, and both AXI ports are idle and accept
       no transfer until the reset ends. The front end keeps running and
       the samples that arrive meanwhile are discarded. When the reset ends
       the core sends its front-end configuration again (reset values) and
       opens the sample path after the front end acknowledges it
   * - ``fe_rst_n`` alone
     - the receiver time, the intake and PPS restart. The core sees every
       stream restart, stops every channel with status and an interrupt,
       and restarts the rings. When the reset ends the core sends its
       front-end configuration again (its programmed values) and opens the
       sample path after the front end acknowledges it
   * - either
     - both ends of each sample FIFO and each crossing are flushed, and
       their ports stay closed until both sides are out of reset, so no
       pointer or half-done transfer survives on one side

No port accepts a transfer while the logic behind it is in reset.

Configuration checks
--------------------

A commit, start or mode change that fails a check is refused, the error code
is latched in the channel's status (or the global status for the E5 mode),
and the configuration-error interrupt is raised.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 1
     - ``CFG_ERR_CODE_LEN``
     - ``code_len`` below 511
   * - 2
     - ``CFG_ERR_TAP_OFF``
     - ``el_off`` or ``vel_off`` above 2,048 (two chips), or ``vel_off``
       below ``el_off``
   * - 3
     - ``CFG_ERR_ALTBOC_EL``
     - ``altboc`` set and the E-L spacing ``2 * el_off`` above 0.33 chip
       (``el_off`` above 168)
   * - 4
     - ``CFG_ERR_INT_LEN``
     - ``int_len`` zero
   * - 5
     - ``CFG_ERR_SEC``
     - a secondary code's ``base + len`` above 2,048
   * - 6
     - ``CFG_ERR_SYM``
     - ``sym_per_chip`` zero, or ``split`` set with ``lobe_ratio`` zero
   * - 7
     - ``CFG_ERR_BUSY``
     - a commit while one is pending, a start of an active channel
   * - 8
     - ``CFG_ERR_START_WINDOW``
     - a start chunk closer than one chunk period to its dispatch deadline
       point or more than 2^20 chunks ahead
   * - 9
     - ``CFG_ERR_E5_MODE``
     - an E5 mode change while an E5 channel is active or an E5 snapshot
       runs
   * - 10
     - ``CFG_ERR_STREAM``
     - an L1 channel with ``sideband_sel`` or ``altboc`` set
   * - 11
     - ``CFG_ERR_SYNC``
     - ``sym.mode`` 3, or ``sym.mode`` other than 0 with ``int_len`` not
       dividing ``N0``, or a split channel with ``sym.lobes`` set and
       ``sym.mode`` 2 with ``int_len`` not dividing ``N1``

.. include:: interface/intake.rst
.. include:: interface/ring.rst
.. include:: interface/sched.rst
.. include:: interface/lane.rst
.. include:: interface/code.rst
.. include:: interface/comb.rst
.. include:: interface/loop.rst
.. include:: interface/sync.rst
.. include:: interface/dec.rst
.. include:: interface/acq.rst
.. include:: interface/meas.rst
.. include:: interface/host.rst
