Acquisition engine
------------------

The acquisition engine (``rb_acq``) captures a snapshot of one stream into its
own sample memory and searches it for one code over a grid of code phases,
Doppler bins and secondary-code hypotheses. The search correlates by an
8,192-point transform, window by window, so every code length is covered. It
keeps the four strongest cells and the sum of all cell powers, and reports
them in one acquisition record. The engine reads the ring and the code
generator only through their lowest-priority ports, so tracking never waits
for it.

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
   * - ``regs``
     - unit
     - register bus (``rb_reg_if``), range ``0x03000`` to ``0x03FFF``
   * - ``snap_rd``
     - requester
     - ring snapshot read port (``rb_ring_rd_if``)
   * - ``ring_status``
     - user
     - ring stream counts and restarts (``rb_ring_status_if``)
   * - ``chip``
     - lane
     - chip port ``LANES`` of the code generator (``rb_chip_if``)
   * - ``record``
     - source
     - acquisition records (``rb_record_if``), ring ``RING_ACQ``
   * - ``snapshot_active``
     - out
     - a snapshot of an E5-band stream (E5, E5L or E5U) is being captured
   * - ``irq_done``
     - out
     - one-cycle pulse when an acquisition record is handed to ``record``

Operation
~~~~~~~~~

A write of CTRL.START runs one search in three phases:

1. Snapshot. Unless CTRL.REUSE is set, the engine mixes, decimates and
   requantizes ``32 * SNAP_WORDS`` snapshot samples from the stream named in
   SNAP_CFG and stores them in its sample memory.
2. Code. The engine reads the ``CODE_LEN`` chips of the code slot named in
   CODE_CFG through its chip port and keeps them.
3. Search. Every cell of the grid is formed and offered to the peak list and
   the power sum, and the record is written.

The engine is busy from the accepted START until its record has been taken
by ``record``. Configuration registers are captured by the phases that use
them, so software must not change them while the engine is busy, and a write
of any register but CTRL while busy is refused.

Registers
~~~~~~~~~

Offsets are byte offsets from ``0x03000``. The unit sees word address
``offset / 4``. Fields not listed read as zero and are ignored on write.
Every register resets to zero with the core.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Meaning
   * - 0x00
     - CTRL
     - 0
     - ``START``
     - write 1 to start a search; reads 0
   * - 0x00
     - CTRL
     - 1
     - ``ABORT``
     - write 1 to abort the running search; reads 0
   * - 0x00
     - CTRL
     - 2
     - ``REUSE``
     - with ``START``, search the stored snapshot without capturing a new one
   * - 0x04
     - STATUS
     - 0
     - ``BUSY``
     - a search runs or its record waits (read only)
   * - 0x04
     - STATUS
     - 1
     - ``SNAPSHOT``
     - the snapshot phase runs
   * - 0x04
     - STATUS
     - 2
     - ``SEARCH``
     - the code or search phase runs
   * - 0x04
     - STATUS
     - 3
     - ``SNAP_VALID``
     - the sample memory holds a complete snapshot
   * - 0x04
     - STATUS
     - 31:16
     - ``COUNT``
     - records written since reset, modulo 2^16 (the next record's ``seq``)
   * - 0x08
     - SNAP_CFG
     - 1:0
     - ``STREAM``
     - stream: 0 L1, 1 E5, 2 E5L, 3 E5U
   * - 0x08
     - SNAP_CFG
     - 7:4
     - ``DECIM``
     - decimation factor ``D`` minus one, so ``D`` is 1 to 16
   * - 0x08
     - SNAP_CFG
     - 11:8
     - ``SHIFT``
     - requantizer shift ``sq``
   * - 0x08
     - SNAP_CFG
     - 27:16
     - ``WORDS``
     - snapshot length in 32-sample words, 1 to 2,048
   * - 0x0C
     - SNAP_FREQ
     - 31:0
     - ``FREQ``
     - mixer rate ``F``, unit 2^-32 cycle per ring sample
   * - 0x10
     - CODE_CFG
     - 5:0
     - ``SLOT``
     - code slot of the searched code
   * - 0x10
     - CODE_CFG
     - 11:8
     - ``SYM``
     - replica symbols per chip, 1 for BPSK, ``2m/n`` for direct BOC(m,n)
   * - 0x10
     - CODE_CFG
     - 22:16
     - ``CH``
     - channel number written into the record header
   * - 0x14
     - CODE_LEN
     - 13:0
     - ``L``
     - code length in chips, 511 to 16,383
   * - 0x18
     - PERIOD
     - 15:0
     - ``M``
     - code period in snapshot samples, 512 to 65,535
   * - 0x1C
     - CODE_RATE
     - 31:0
     - ``R``
     - code rate, unit 2^-32 chip per snapshot sample
   * - 0x20
     - LFSR_INIT
     - 13:0, 29:16
     - ``A``, ``B``
     - register states that output chip 0 of an LFSR code (the slot's
       initial states); ignored for a RAM code
   * - 0x24
     - SHAPE
     - 4:0
     - ``K``
     - code periods summed coherently, 1 to 16
   * - 0x24
     - SHAPE
     - 12:8
     - ``Q``
     - blocks summed non-coherently, 1 to 16
   * - 0x24
     - SHAPE
     - 22:16
     - ``H``
     - secondary-code hypotheses, 1 to 64
   * - 0x28
     - HYP_LO
     - 31:0
     - 
     - bits 31:0 of the 64-bit hypothesis pattern ``Z``
   * - 0x2C
     - HYP_HI
     - 31:0
     - 
     - bits 63:32 of ``Z``
   * - 0x30
     - BIN_FIRST
     - 31:0
     - ``F0``
     - frequency of bin 0, unit 2^-32 cycle per snapshot sample
   * - 0x34
     - BIN_STEP
     - 31:0
     - ``FS``
     - bin spacing, same unit
   * - 0x38
     - BIN_COUNT
     - 7:0
     - ``NB``
     - Doppler bins, 1 to 255
   * - 0x3C
     - SCALE_FWD
     - 12:0
     - ``MASK_D``
     - scaled stages of the signal transforms
   * - 0x3C
     - SCALE_FWD
     - 28:16
     - ``MASK_C``
     - scaled stages of the replica transforms
   * - 0x40
     - SCALE_INV
     - 12:0
     - ``MASK_I``
     - scaled stages of the inverse transforms
   * - 0x40
     - SCALE_INV
     - 20:16
     - ``PSH``
     - product shift, 0 to 31
   * - 0x44
     - CYCLES
     - 31:0
     - 
     - core cycles of the last search, from the cycle after the START access
       to the record's first beat (read only)

Register accesses are answered in the cycle after they are taken.
``req_ready`` is high whenever ``rst_n`` is high. An access is answered with
an error, and changes nothing, when:

* its word address is not listed above, or its byte strobes are not all set
  on a write;
* it writes a register other than CTRL while BUSY is set, or writes STATUS
  or CYCLES;
* it writes CTRL.START while BUSY is set (the running search goes on);
* it writes CTRL.START with ``K``, ``Q``, ``H`` or ``NB`` zero, ``H + K``
  above 65, ``L`` below 511, ``M`` below 512, ``M`` not above ``L``, ``SYM``
  zero, or REUSE set while SNAP_VALID is clear;
* it writes CTRL.START without REUSE while the stream in SNAP_CFG is not
  running (``running`` of the ring status).

A write of ABORT while BUSY is clear does nothing and is answered OKAY.
Writing START and ABORT together is a START.

Snapshot
~~~~~~~~

At the accepted START the engine takes the stream's written count ``W``
(``written`` of the ring status divided by 32) as the first word position
``p0``, so the snapshot begins with stream sample ``s0 = 32 * p0``, the first
sample written after the start. It reads positions ``p0`` to
``p0 + D * WORDS - 1`` in order through ``snap_rd``. Position ``p`` is
requested once ``W`` is above ``p`` and at least 32, and never more than two
requests are outstanding.

Ring sample ``n`` of the snapshot (stream sample ``s0 + n``) with levels
``I`` and ``Q`` is mixed by the phase ``psi(n) = n * F`` (mod 2^32) with
the lane's wipeoff table (lane arithmetic): ``m = psi(n) >> 26``,
``I' = I*C + Q*S`` and ``Q' = Q*C - I*S``. Snapshot sample ``i`` sums the
mixed samples ``n = D*i`` to ``D*i + D - 1``, separately for I and Q, and is
stored as the codes ``clamp((sum >> sq), -8, 7)``. Its levels are ``2c + 1``
as for ring samples. The sample memory holds 65,536 samples. The search reads
snapshot sample ``i`` as zero when ``i`` is at or above ``32 * WORDS``, with
WORDS as SNAP_CFG holds it at the START of the search, also with REUSE. A
REUSE search with a larger WORDS than the stored snapshot reads samples that
hold no defined value.

A response with ``resp_overrun`` set, or a ``restart`` pulse of the
snapshot's band while the snapshot runs, ends the search: no further ring
read is requested, and once the outstanding answers have arrived the record
is written with flag ``LOST``. SNAP_VALID stays clear.
``snapshot_active`` is high when the stream is E5, E5L or E5U, from the
second cycle after the START access is taken until the last word is stored,
or after a loss or abort until the last outstanding ring answer has
arrived.

Code
~~~~

The engine requests the slot's chips in windows of 16 beats that start every
480 chips (the last window has only the beats up to chip ``L - 1``), with
``req_data_en`` = 0, no secondary code and ``req_ch`` = ``CH``. The first
window carries the LFSR states from LFSR_INIT and captures the states at chip
480, which the next window carries, and so on. ``code(x)`` is +1 for a code bit
0 and -1 for a bit 1, as in the core section.

Search grid
~~~~~~~~~~~

The grid is spanned by the hypothesis ``h`` (0 to ``H-1``), the Doppler bin
``b`` (0 to ``NB-1``) and the code phase ``tau`` (0 to ``M-1``). A cell's
power is summed non-coherently over blocks ``q`` (0 to ``Q-1``). Block ``q``
correlates ``K`` code periods starting at snapshot sample
``q * K * M + tau``:

``y_q(tau) = sum over n from 0 to K*M-1 of x_b(q*K*M + tau + n) * c_h(n)``

where ``x_b(i)`` is snapshot sample ``i`` mixed to bin ``b`` and ``c_h(n)``
is the replica. This equals folding ``K`` periods with the hypothesis signs
and correlating one period, and it uses real samples up to the last lag plus
``K`` periods, so nothing is extended periodically. A search therefore needs
a snapshot of at least ``Q*K*M + W*4096`` samples (``W`` below), one window
more than the folding itself, and samples beyond the snapshot read as zero.

Bin mixing
~~~~~~~~~~

Bin ``b`` has the rate ``f_b = F0 + b * FS`` (mod 2^32). Snapshot sample
``i`` with levels ``(I, Q)`` becomes ``x_b(i) = (I*C + Q*S, Q*C - I*S)``
with ``C`` and ``S`` from the lane's wipeoff table at index
``((i * f_b) mod 2^32) >> 26``. The phase counts from snapshot sample 0, so
every block and window of a bin shares one phase reference.

Replica
~~~~~~~

For ``0 <= n < K*M`` let ``k = n div M`` (the period) and ``n' = n mod M``.
The code phase is ``P = n' * R`` (64 bits), the chip is
``x = (P >> 32) mod L`` and the chip fraction ``u = P mod 2^32``. The
replica is

``c_h(n) = code(x) * sub(u) * z(h + k)``

where ``sub(u)`` is +1 when ``SYM`` is 1 and otherwise +1 for even and -1 for
odd ``((u >> 24) * SYM) >> 8``, and ``z(j)`` is +1 when bit ``j`` of the
hypothesis pattern ``Z`` is 0 and -1 when it is 1. The replica restarts at
chip 0 at every period, so ``R`` is normally ``L * 2^32 / M`` rounded down.
Because ``R`` is below 2^32 the replica advances less than one chip a
sample, so the period must be longer than the code (``M > L``); a code at one
sample a chip is searched at two samples a chip with half the decimation.

Windows and segments
~~~~~~~~~~~~~~~~~~~~

Code phases are searched in windows of 4,096 lags: window ``w`` covers
``tau = 4096*w + t`` for ``0 <= t < 4096``, and ``W = ceil(M / 4096)``
windows cover the period. Lags at or above ``M`` in the last window are
dropped, so every code phase is searched exactly once.

The replica is cut into segments of 4,096 samples, ``J = ceil(K*M / 4096)``
of them. For window ``w``, block ``q`` and segment ``j`` the engine
transforms two 8,192-sample frames:

* the signal frame ``d(m) = x_b(q*K*M + 4096*w + 4096*j + m)`` for
  ``0 <= m < 8192``, scaled by ``MASK_D``;
* the replica frame ``r(m) = c_h(4096*j + m)`` for ``m < 4096`` and
  ``4096*j + m < K*M``, and 0 otherwise, as the complex value
  ``(16384 * r(m), 0)``, scaled by ``MASK_C``. With every stage scaled
  (``MASK_C`` = 0x1FFF) no replica output can saturate.

Because the replica frame is zero from ``m = 4096`` on, the circular
correlation of the two frames has no wrap at lags below 4,096, and the sum
over the segments gives ``y_q(4096*w + t)`` for every ``t`` below 4,096.

Spectra are multiplied in the transform's output order. With ``D(p)`` and
``C(p)`` the outputs at position ``p``:

* ``pr = Dr*Cr + Di*Ci`` and ``pi = Di*Cr - Dr*Ci`` (exact);
* ``p' = sat16(rnd(pr, PSH)), sat16(rnd(pi, PSH))``;
* ``A(p) = p'`` for segment 0 and ``A(p) = sat16(A(p) + p')`` for each
  later segment, per component.

``A`` is then inverse transformed with ``MASK_I``, fed in bin order, that is
``A`` at position ``bitrev13(k)`` for input ``k``. The inverse output at
position ``p`` is lag ``t = bitrev13(p)``. Only even positions (lags below
4,096) are used. Its power is ``a_r^2 + a_i^2`` (32 bits unsigned), and the
cell power is ``E = sat32(sum over q of power)``, summed in ``q`` order.

The search visits ``h`` in the outermost loop, then ``b``, then ``w``, then
``q``, then ``j``. After the last block of a window it offers the window's
cells with ``tau < M`` in order of ascending inverse output position ``p``.

Transform
~~~~~~~~~

The transform is an 8,192-point radix-2 decimation-in-frequency FFT in 16-bit
fixed point with 13 stages. Its input is ``x[0..8191]`` in natural order,
with 16-bit signed components. Stage ``s`` (0 to 12) with span
``g = 4096 >> s`` updates, for every block start ``a0`` that is a multiple of
``2g`` and every ``k`` from 0 to ``g-1``, the pair ``u = x[a0+k]`` and
``v = x[a0+k+g]``:

* ``sum = u + v`` and ``dif = u - v``, per component (17 bits, exact);
* if bit ``s`` of the stage mask is set, ``sum = (sum + 1) >> 1`` and
  ``dif = (dif + 1) >> 1`` (round half up), else unchanged;
* ``x[a0+k] = sat16(sum)``;
* ``x[a0+k+g] = tw(sat16(dif), e)`` with the twiddle index ``e = k << s``.

``tw(z, 0) = z``. For ``e`` from 1 to 4,095, with ``c = TC[e]`` and
``s = TS[e]``, the forward transform forms
``(zr*c + zi*s, zi*c - zr*s)`` and the inverse transform
``(zr*c - zi*s, zi*c + zr*s)``, and each component is
``sat16(rnd(product sum, 15))``. The tables come from the quarter-wave table
``QW[i] = round(32767 * cos(2*pi*i/8192))`` for ``0 <= i <= 2048``:

* ``TC[e] = QW[e]`` and ``TS[e] = QW[2048 - e]`` for ``e <= 2048``;
* ``TC[e] = -QW[4096 - e]`` and ``TS[e] = QW[e - 2048]`` for ``e > 2048``.

``rnd(x, n)`` is ``(x + 2^(n-1)) >> n`` for ``n >= 1`` and ``x`` for
``n = 0``. ``sat16`` and ``sat32`` clamp to the signed 16-bit range and to
0 to 2^32-1. After stage 12, position ``p`` holds bin ``bitrev13(p)``, the
13-bit reversal of ``p``, and the transform streams its outputs in position
order. Without scaling the forward transform approximates
``X[k] = sum x[n] * exp(-2*pi*j*n*k/8192)`` and the inverse the same with
``+j``, without the factor 1/8192.

Peaks and noise floor
~~~~~~~~~~~~~~~~~~~~~

The engine keeps four peaks, each a cell's power ``E``, code phase ``tau``,
bin ``b`` and hypothesis ``h``, ordered by power. All start empty. An offered
cell is inserted before the first peak that is empty or has a lower power,
and the last peak drops out. A cell equal in power to a kept peak goes behind
it, so among equal powers the earlier cell ranks first, and a cell of power 0
is never inserted. The power sum is the 64-bit sum of ``E`` over every offered
cell, and the cell count is ``H * NB * M``. The mean power (sum over count)
is the noise floor estimate.

Record
~~~~~~

Every search ends with one record of four beats on ring ``RING_ACQ``,
followed by an ``irq_done`` pulse in the cycle its last beat is taken. The
host turns it into IRQ_ACQ_DONE.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 63:0
     - header: ``rec_type`` 4, ``ch`` = ``CH``, ``gen`` 0, ``length_beats``
       4, ``seq`` = STATUS.COUNT before the record, ``flags`` below
   * - 0
     - 105:64
     - ``s0``, stream sample count of snapshot sample 0
   * - 0
     - 107:106
     - snapshot stream
   * - 0
     - 127:108
     - zero
   * - 1
     - 63:0
     - power sum
   * - 1
     - 95:64
     - cell count
   * - 1
     - 127:96
     - core cycles from START to this record (as CYCLES), saturating at
       2^32-1
   * - 2
     - 63:0, 127:64
     - peak 0, peak 1
   * - 3
     - 63:0, 127:64
     - peak 2, peak 3

A peak field holds the power in bits 31:0, ``tau`` in 47:32, ``b`` in 55:48,
``h`` in 61:56 and a set bit 63 when the peak is not empty. An empty peak is
all zero.

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Name
     - Meaning
   * - 0
     - ``DONE``
     - the whole grid was searched
   * - 1
     - ``ABORTED``
     - ABORT was written during the search
   * - 2
     - ``LOST``
     - the snapshot fell behind the ring or its stream restarted

With ``ABORTED`` or ``LOST`` set, the power sum, cell count and peaks hold no
defined value. A record with ``REUSE`` carries the ``s0`` and stream of the
stored snapshot.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - START while BUSY
     - answered with an error; the running search goes on unchanged
   * - ABORT while BUSY
     - the engine issues no further ring or chip request, finishes the
       transform frame it is feeding and feeds only idle frames after it,
       waits for its outstanding answers and for the transform to drain,
       and writes the record with ``ABORTED``; SNAP_VALID stays clear when
       the abort came during the snapshot phase and set when it came later
   * - ring words overwritten before the snapshot reads them
     - the search ends with ``LOST``
   * - snapshot read and a lane read on one ring macro
     - the lane first; the snapshot waits
   * - acquisition and lane chip requests on one code bank
     - the lane first
   * - record port not ready
     - the engine holds the record and stays BUSY; a record is never
       dropped by the engine, while the host may drop it when its FIFO is
       full
   * - core reset during a search
     - the search ends without a record, SNAP_VALID clears
