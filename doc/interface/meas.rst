Measurement and time
--------------------

rb_meas generates the pulse per second and captures the time mark on
fe_clk, and latches every channel's code and carrier phase at common
measurement epochs in the core. Its time base is the intake's tick counter
(``fe_tick``, see the intake section), which rb_meas reuses rather than
counting a second one. The measurement records leave through host ring 1
(measurement), and the unit's registers are in the range ``0x02000`` to
``0x02FFF``.

Ports
~~~~~

=======================  =====  ==============================================
Port                     Dir    Meaning
=======================  =====  ==============================================
fe_clk, fe_rst_n         in     front-end clock and synchronous reset
fe_tick                  in     receiver time from the intake
time_mark                in     time-mark pin, asynchronous
pps_out                  out    pulse per second, fe_clk
clk, rst_n               in     core clock and synchronous reset
regs                     unit   rb_reg_if, the unit's registers
record                   src    rb_record_if, measurement records (ring 1)
ring_status              user   rb_ring_status_if, stream origins
chan_live[CHANNELS]      in     channel active or its start pending
chan_next_chunk          in     per channel, the next chunk it will process
chan_stream              in     per channel, its reference stream
chan_ended[CHANNELS]     in     a channel's generation advanced (start, stop
                                or restart), one cycle, with the first flags
                                that show it
job_fire[LANES]          in     a lane takes a job (``valid`` and ``ready``)
job[LANES]               in     the job a lane takes (``job_t``)
irq_time_mark            out    one-cycle event per time-mark capture
=======================  =====  ==============================================

The channel views come from the scheduler's channel flags, and
``CHANNELS`` is L1_CHANNELS + E5_CHANNELS.

Time in the core
~~~~~~~~~~~~~~~~

The front end sends ``fe_tick`` to the core repeatedly through a handshake
crossing, one value whenever the previous one has been taken. The core keeps
the last value received as its known time ``K``. ``K`` is never ahead of
``fe_tick`` and lags it by a few ticks. TIME_LO and TIME_HI read ``K``, and
STATUS.TIME_VALID is set by the first value received after a core reset.
Software waits for TIME_VALID before it programs epochs. The first value
sent after a front-end reset is marked. Its arrival in the core with
TIME_VALID already 1 is the core's front-end restart event, at which ``K``
restarts from the new run's tick. A marked value that sets TIME_VALID (the
first after both resets) is no restart.

Measurement epochs
~~~~~~~~~~~~~~~~~~

An epoch is one tick instant ``T``. Epochs are periodic or commanded.

* Periodic: while CTRL.PERIODIC and STATUS.TIME_VALID are 1 the unit forms
  ``D = K - NEXT`` modulo 2^64 as a signed 64-bit number. When ``D >= -64``
  the epoch is due: NEXT is taken as ``T`` and NEXT advances by INTERVAL
  (modulo 2^64). The due epoch is skipped instead when ``D >= -32`` (its
  instant has too nearly passed) or when an epoch is still open, and NEXT
  advances all the same. After NEXT changes the comparison waits six cycles,
  so a NEXT far in the past is caught up one INTERVAL per six cycles, each
  step a skipped epoch. INTERVAL must not be zero.
* Commanded: a write of COMMAND takes ``T = K + 64``, with ``K`` as it was
  two cycles before, or is skipped when an epoch is still open or
  STATUS.TIME_VALID is 0.

A skipped epoch counts in SKIP_COUNT and takes no epoch number. When a
periodic epoch and a command fall in the same cycle, the periodic epoch is
taken and the command skipped. A write of NEXT_HI takes effect with the value
written to NEXT_LO before it. Because ``K`` lags ``fe_tick`` by far less than
32 ticks, the sample at ``T`` has not reached the core when the epoch is taken,
so no chunk that contains ``T`` has been dispatched yet.

Taking an epoch gives it the next epoch number ``E`` (EPOCH_COUNT before it
counts, from 0 after a core reset) and fixes its reporting set. For each
stream ``s`` with origin ``O_s`` and ``t_s`` ticks per sample (2 for L1, E5L
and E5U, 1 for E5), ``T`` lies in chunk

   k_s = ((T - O_s) mod 2^64) >> (9 + t_s)   (low 32 bits)

at tick offset

   d_s = (T - O_s) mod 2^(9 + t_s),

provided the stream is running and ``T - O_s``, as a signed 64-bit number,
is not negative. Otherwise the stream has no chunk at ``T``. A channel's reference stream is the stream of its lobe 0: L1
for an L1 channel, E5 in full-band mode, and in sideband mode E5U for a
single-lobe channel with ``sideband_sel`` = 1 and E5L otherwise. A channel is
a member of the epoch when, in the cycle its reporting set is fixed (the
fourth cycle after the one in which the epoch is taken), its ``chan_live``
flag is set, its reference stream has a chunk at ``T``, and its
``chan_next_chunk`` is at most ``k_s``. A channel that ends in that cycle is a member and ends absent. A
channel started later, or whose run begins after chunk ``k_s``, is outside
the set and is ignored.

A member reports when a lane takes its job for chunk ``k_s``. The job holds
the NCO state at the chunk's first sample and every update that applies to
that chunk, and the unit extrapolates it to ``T`` as given below and writes a
channel record. A member ends without a report (absent) when its run ends
(a stop, a start or a stream restart advances its generation) before that
job is taken, or when one of its jobs for a later chunk is taken. The epoch
closes when every member has reported or ended, or when BOUND core cycles
have passed since its reporting set was fixed (to within two cycles),
whichever comes first. The members still waiting at the bound are missing.
A member whose job comes while the unit's capture queue (four jobs) is full
is missing too; the queue drains at one job per four cycles, faster than
the scheduler hands out jobs. Jobs taken after the close are ignored. The epoch
record follows the channel records of the epoch, and the epoch stays open
until its epoch record has been passed to the host.

Extrapolation
~~~~~~~~~~~~~

For a member the job gives ``theta``, ``cycles``, ``idx``, ``frac``,
``epoch`` and ``sec_idx[0]`` of ``dyn.nco``, the carrier rate ``f`` and code
rate ``r`` of ``ctl``, ``sc_offset``, ``code_len`` ``L``, ``int_len`` and the
secondary code length ``len0 = sec[0].len``. With ``d = d_s`` and ``t = t_s``
of the reference stream, the unit forms:

1. Alignment. If ``ctl.sync_toggle`` differs from ``dyn.nco.sync_toggle``,
   ``epoch`` becomes ``epoch + epoch_delta`` and ``sec_idx[0]`` becomes
   ``sec_idx[0] + sec_delta[0]``, each wrapped into ``[0, int_len)`` and
   ``[0, len0)`` (it stays 0 when ``len0`` is 0), as the lane does at the
   chunk's start.
2. Carrier phase ``C = (cycles * 2^32 + theta + ((f * d) >> (t - 1))) mod
   2^64``. ``f * d`` is the signed 43-bit product of the signed rate and the
   unsigned offset, and ``>>`` is an arithmetic shift, which rounds toward
   minus infinity.
3. Code phase ``Q = idx * 2^32 + frac + ((r * d) >> (t - 1))``, with the
   unsigned product. If ``Q >= L * 2^32`` the code wrapped at or before ``T``:
   ``W = 1`` and ``P = Q - L * 2^32``. Otherwise ``W = 0`` and ``P = Q``.
4. Epoch and secondary index at ``T``. With ``W = 1`` the epoch count
   advances by one and becomes 0 at ``int_len``, and the secondary index
   advances by one and becomes 0 at ``len0`` (it stays 0 when ``len0`` is 0).
   An epoch count of 0 after the advance means ``T`` lies on an integration
   boundary or after it in this chunk, and the measurement belongs to the new
   integration.
5. Fine delay ``F``. For a split-lobe channel (``split`` = 1), ``F = P +
   sc_offset`` with the signed offset, increased by ``L * 2^32`` when it is
   negative and decreased by ``L * 2^32`` when it reaches ``L * 2^32``. For a
   single-lobe channel ``F = P``.

``Q`` fits in 46 bits, because ``r <= 2^30 + 2^16`` and
``d >> (t - 1) < 1024``. Rates, ``sc_offset``, the loop mode and the chunk
are reported as taken from the job.

Records
~~~~~~~

Every record of the unit is 4 beats (64 bytes) of type 2 (measurement). The
header's ``flags`` bits 1:0 give the kind: 0 channel record, 1 epoch record,
2 time-mark record. Bits of a beat not listed are zero.

Channel record, one per reporting member and epoch. ``ch`` and ``gen`` are
the job's. ``seq`` counts the channel's channel records, and restarts at 0
with a record whose ``gen`` differs from that of the channel's previous
channel record (after a core reset the previous ``gen`` counts as 0), so it
runs from 0 after each start.

==========  ==========  ========================================================
Beat        Bits        Field
==========  ==========  ========================================================
0           63:0        header, ``flags`` bit 2 ``split``, bit 3 ``W``
0           95:64       epoch number ``E``
0           127:96      chunk ``k_s``
1           63:0        carrier phase ``C``, unit 2^-32 cycle
1           109:64      code phase ``P``, unit 2^-32 chip
2           45:0        fine delay ``F``, unit 2^-32 chip
2           95:64       carrier rate ``f``
2           127:96      code rate ``r``
3           31:0        ``sc_offset``
3           39:32       epoch count at ``T``
3           50:40       ``sec_idx[0]`` at ``T``
3           54:52       loop mode
3           74:64       tick offset ``d``
3           81:80       reference stream (``stream_t``)
==========  ==========  ========================================================

Epoch record, one per epoch taken, after the epoch's channel records.
``ch`` is 127, ``gen`` 0 and ``seq`` the low 16 bits of ``E``. ``flags`` bit
2 is set when the bound closed the epoch and bit 3 when the epoch was
commanded. Bit ``c`` of a mask is channel ``c``, and the reporting set is
the union of the three masks.

==========  ==========  ========================================================
Beat        Bits        Field
==========  ==========  ========================================================
0           63:0        header
0           127:64      ``T``
1           127:0       members that reported
2           127:0       members that ended without a report (absent)
3           127:0       members still waiting at the bound, or whose job
                        found the capture queue full (missing)
==========  ==========  ========================================================

Time-mark record, one per capture. ``ch`` is 127, ``gen`` 0 and ``seq`` the
low 16 bits of the capture count before this capture. ``flags`` bit 2 is set
when marks were lost before this one.

==========  ==========  ========================================================
Beat        Bits        Field
==========  ==========  ========================================================
0           63:0        header
0           127:64      stamp (tick)
1           31:0        captures before this one (MARK_COUNT)
1           63:32       marks lost so far (MARK_LOST)
==========  ==========  ========================================================

Channel records leave in the order in which their jobs were taken, and an
epoch record after every channel record of its epoch. A time-mark record
goes ahead of channel records still waiting in the unit. A record that the
host cannot take is dropped and counted by the host, so the unit never
waits.

Pulse per second
~~~~~~~~~~~~~~~~

A write of PPS_CTRL sends the whole PPS configuration (enable, PERIOD, WIDTH
and OFFSET) to the front end, which applies it at once as one word. Writes of
the other PPS registers take effect with the next PPS_CTRL write. With the
configuration applied, the edge instants are ``E_m = OFFSET + m * PERIOD``
for ``m >= 0``, and ``pps_out`` is high in every fe_clk cycle whose tick
count ``t`` satisfies ``E_m < t <= E_m + WIDTH`` for some edge that the
generator has reached, so ``pps_out`` rises one tick after each edge
instant. The generator keeps the next edge instant ``N``, set to OFFSET in
the cycle the configuration arrives. In every later cycle with tick ``t`` and
the generator enabled: if
``t = N`` the pulse starts and ``N`` advances by PERIOD, and if ``t > N``
``N`` advances by PERIOD without a pulse, so an offset in the past is caught
up one period per cycle. A pulse in progress ends after WIDTH ticks even if
a new configuration arrives, and a WIDTH at or above PERIOD keeps
``pps_out`` high. PERIOD must not be zero. A configuration with
PPS_CTRL.ENABLE at 0 takes ``pps_out`` low in the next cycle and keeps it
low.

Time mark
~~~~~~~~~

``time_mark`` passes a two-stage synchronizer into fe_clk. A rising edge is
captured with the stamp ``t``, the tick count of the fe_clk cycle that begins
with the edge at which the first synchronizer stage sampled the mark high.
A metastable sample can move the stamp one tick later. The mark must stay
high and low for at least two fe_clk cycles each. The front end holds one
capture until the core has taken it. A mark that arrives while a capture is
held is lost and counted, and the count travels with the next capture. In
the core each capture sets MARK_LO and MARK_HI, counts in MARK_COUNT, adds
its lost marks to MARK_LOST, raises ``irq_time_mark`` (IRQ_TIME_MARK) and
writes a time-mark record.

Registers
~~~~~~~~~

Offsets are from ``0x02000``. The unit sees the word address (offset / 4).
An unlisted offset is answered with an error (SLVERR). Writes to a read-only
register are answered OKAY and ignored. Every register takes the byte
strobes.

==========  ==============  ======  ===============  ============================================
Offset      Name            Access  Reset            Bits
==========  ==============  ======  ===============  ============================================
0x00        CTRL            RW      0                0 PERIODIC
0x04        COMMAND         WO      0                any write takes a commanded epoch
0x08        INTERVAL        RW      81,840           31:0 epoch period in ticks (1 ms)
0x0C        BOUND           RW      0x0004_0000      31:0 core cycles from taking to closing
0x10        NEXT_LO         RW      0                next periodic instant, bits 31:0
0x14        NEXT_HI         RW      0                bits 63:32
0x18        EPOCH_COUNT     RO      0                epochs taken
0x1C        SKIP_COUNT      RO      0                epochs skipped
0x20        STATUS          RO      0                0 OPEN, 1 TIME_VALID
0x24        TIME_LO         RO      0                ``K`` bits 31:0, latches bits 63:32
0x28        TIME_HI         RO      0                ``K`` bits 63:32 as latched
0x2C        LAST_T_LO       RO      0                ``T`` of the last epoch taken, bits 31:0
0x30        LAST_T_HI       RO      0                bits 63:32
0x40        PPS_CTRL        RW      0                0 ENABLE; a write sends the configuration
0x44        PPS_PERIOD      RW      81,840,000       31:0 ticks
0x48        PPS_WIDTH       RW      8,184,000        31:0 ticks
0x4C        PPS_OFFSET_LO   RW      0                bits 31:0
0x50        PPS_OFFSET_HI   RW      0                bits 63:32
0x60        MARK_LO         RO      0                last stamp bits 31:0, latches bits 63:32
0x64        MARK_HI         RO      0                last stamp bits 63:32 as latched
0x68        MARK_COUNT      RO      0                captures
0x6C        MARK_LOST       RO      0                marks lost
==========  ==============  ======  ===============  ============================================

The counters wrap at 2^32. NEXT_LO is held until NEXT_HI is written, and then
both take effect together. Reading NEXT_LO and NEXT_HI gives the next
periodic instant, which advances as epochs are taken.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - epoch instant ``T`` on a member's integration boundary (a dump)
     - the channel record belongs to the new integration: the epoch count
       at ``T`` is 0, and ``W`` is 1 except for a boundary at the chunk's
       epoch wrap at its end (reported as sample 0 of the next chunk),
       whose job already holds the wrapped phase, so ``W`` is 0. The dump
       itself is unaffected
   * - epoch due while the previous epoch is open
     - the new epoch is skipped and counted; a periodic epoch still
       advances NEXT
   * - periodic epoch and COMMAND in the same cycle
     - the periodic epoch is taken, the command skipped
   * - stop or restart of a member before its job for ``k_s`` is taken
     - absent in the epoch record; jobs of the new run are ignored
   * - stop of a member after its job was taken
     - the channel record stands
   * - channel started after the epoch was taken
     - outside the set, ignored, even if its start chunk is at most ``k_s``
   * - front-end reset while an epoch is open
     - every member of a restarted stream ends (absent) and the epoch
       closes when none is waiting. When the new run's first tick arrives
       CTRL.PERIODIC is cleared and ``K`` restarts
   * - core reset while an epoch is open
     - the epoch is lost without a record; every register returns to reset
   * - write of PPS registers while a configuration is crossing
     - the last PPS_CTRL write wins; each write sends the configuration once
       the previous one has been taken
   * - time mark while a capture is held in the front end
     - lost and counted
   * - time marks during a core reset alone
     - the front end holds the first capture, which reaches the core when
       its reset ends, and counts the later marks as lost; the count
       travels with the capture after the held one

Resets
~~~~~~

A core reset returns every register and the epoch state to reset, and the
core then sends its PPS configuration (the reset values, PPS disabled) to the
front end. A front-end reset disables the PPS output and clears the held
capture. When the core sees the front end's restart it clears CTRL.PERIODIC
and sends its programmed PPS configuration again. The
crossings are flushed by either reset as every crossing is.
