Host interface
--------------

rb_host is the block's only software-visible unit. It contains an AXI4-Lite
slave with 32-bit data and a 20-bit byte address, the shadow channel
configuration, the staging register for the code and secondary memories, the
interrupt logic, and an AXI4 write master with 128-bit data that copies
records into five rings in host memory. Both ports run on core_clk and are
reset by core_rst_n. The C register header ``include/rb_regs.h`` carries every
offset, shift and mask of this section.

Unit parameters
~~~~~~~~~~~~~~~

=================  ==============================================================
Parameter          Meaning
=================  ==============================================================
``L1_CHANNELS``    channels 0 to L1_CHANNELS-1 are L1/E1 channels
``E5_CHANNELS``    the next E5_CHANNELS channels are L5/E5 channels
``LANES``          lane count, reported in BUILD
``RECORD_INPUTS``  record inputs, 1 to 5. Input i feeds host ring i
``FIFO_BEATS``     record FIFO depth per ring in 128-bit beats (power of two)
``OUTSTANDING``    bursts in flight per ring (power of two, at most 16)
=================  ==============================================================

Both builds use RECORD_INPUTS = 5, FIFO_BEATS = 256 and OUTSTANDING = 4. Input
0 carries the combiner's dump records, input 1 the measurement unit's
records, input 2 the synchronization unit's symbol records, input 3 the
acquisition records and input 4 the decoder's decoded-frame records.

AXI4-Lite slave
~~~~~~~~~~~~~~~

Write address and write data are taken into two separate holding registers.
``s_axil_awready`` is high while the address register is empty and
``s_axil_wready`` while the data register is empty, so AW and W can arrive in
either order or in the same cycle. A write is performed once both are held,
and both registers are freed when it starts. Exactly one access is performed
at a time. A write response is held in ``s_axil_bvalid`` until taken, and the
next access starts only after the response of the previous one has been
taken, so at most one write and one read are held in the slave at any time.

When a complete write and a read are both waiting as the slave becomes free,
the kind of access that was not performed last goes first. After reset a
write goes first. Every access sees the effects of all accesses performed
before it, so a read performed after a write to the same register returns the
written value.

``s_axil_awprot`` and ``s_axil_arprot`` are ignored, as are address bits
1:0. Every register takes
``s_axil_wstrb`` per byte: a byte whose strobe is low keeps its old value
(for write-1-to-clear bits, a low strobe clears nothing). Writes to COMMIT,
START, STOP, REARM and the memory windows act whatever their data and
strobes, except that the memory windows merge bytes as described below.

While ``rst_n`` is low every ready and valid output is low. The first cycle
with ``rst_n`` high already accepts AW, W and AR.

Responses
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - an address in no register of the map, including ``0x07000`` to
       ``0x0FFFF`` and ``0x58000`` to ``0xFFFFF``, a channel block at or above L1_CHANNELS + E5_CHANNELS
       (offsets ``0xC0`` to ``0xFF`` included) and an unlisted channel offset
     - SLVERR
   * - an access forwarded to a unit (see below)
     - SLVERR when the unit answers with an error, otherwise OKAY
   * - CFGk write while the channel's commit is pending
     - SLVERR
   * - ring BASE_LO, BASE_HI or SIZE write while the ring is enabled or has
       a burst outstanding
     - SLVERR
   * - REARM while the ring is stopped and has a burst outstanding
     - SLVERR
   * - write to a read-only register
     - OKAY, no effect
   * - read of a write-only register or of a memory window
     - OKAY, zero
   * - every other access
     - OKAY

An access answered SLVERR changes no state and reads as zero.

Unit registers
^^^^^^^^^^^^^^

The host holds no register of the unit ranges. It forwards each access in
them as one request on the unit's register bus (``rb_reg_if``) and holds the
AXI4-Lite response until the unit answers. The unit sees the access's write
flag, data and byte strobes (zero for a read) and a 16-bit word address.

.. list-table::
   :header-rows: 1

   * - Byte offset
     - Unit (``reg_unit_t``)
     - Word address seen by the unit
   * - ``0x01000`` to ``0x01FFF``
     - 0, intake
     - ``(offset - 0x01000) / 4``
   * - ``0x02000`` to ``0x02FFF``
     - 1, measurement
     - ``(offset - 0x02000) / 4``
   * - ``0x03000`` to ``0x03FFF``
     - 2, acquisition
     - ``(offset - 0x03000) / 4``
   * - ``0x04000`` to ``0x04FFF``
     - 3, combiner
     - ``(offset - 0x04000) / 4``
   * - ``0x05000`` to ``0x05FFF``
     - 4, loop
     - ``(offset - 0x05000) / 4``
   * - ``0x06000`` to ``0x06FFF``
     - 5, decoder
     - ``(offset - 0x06000) / 4``
   * - ``0x50000`` to ``0x57FFF``
     - 5, decoder (code memory)
     - ``0x8000 + (offset - 0x50000) / 4``
   * - ``0x10000 + 0x100c + 0xC0`` to ``0x10000 + 0x100c + 0xFF``,
       channel ``c`` below L1_CHANNELS + E5_CHANNELS
     - 4, loop
     - ``0x8000 + 16c + (channel offset - 0xC0) / 4``

The request is raised once the address is decoded, three cycles after the
sequencer takes the access, and held until the unit takes it
(``req_ready``). The unit answers exactly once, one cycle or
more after taking the request, and never waits. An answer with ``resp_err``
high becomes SLVERR with read data zero. Otherwise the access is answered
OKAY, and a read returns ``resp_rdata``. No other access is performed while a
forwarded access waits, so a unit that is slow to answer delays every later
access.

Register map
~~~~~~~~~~~~

Addresses are byte offsets from the block's base. All registers are 32 bits.
Undefined bits read as zero and ignore writes.

Global registers
^^^^^^^^^^^^^^^^

===============  ====================  =======  ======================
Offset           Name                  Access   Reset
===============  ====================  =======  ======================
0x000            ID                    RO       0x5242_4753
0x004            VERSION               RO       0x0001_0000
0x008            BUILD                 RO       parameters, see below
0x010            CTRL                  RW       0
0x014            E5_MODE               RW       0 (full band)
0x018            CMD_STATUS            RO       0
0x020 + 8s       IF_RATE_LO(s)         RW       0
0x024 + 8s       IF_RATE_HI(s)         RW       0
0x040            LATE_COUNT            RO       input
0x044            OVERRUN_COUNT         RO       input
0x048            REFUSED_COUNT         RO       0
0x04C            FE_STATUS             RO       0
0x050            L1_DROP_COUNT         RO       input
0x054            E5_DROP_COUNT         RO       input
0x080            IRQ_STATUS            W1C      0
0x084            IRQ_ENABLE            RW       0
0x088            IRQ_RAW               RO       0
0x0C0 + 0x10s    STREAM_COUNT_LO(s)    RO       0
0x0C4 + 0x10s    STREAM_COUNT_HI(s)    RO       0
0x0C8 + 0x10s    STREAM_ORIGIN_LO(s)   RO       0
0x0CC + 0x10s    STREAM_ORIGIN_HI(s)   RO       0
0x100 + 0x40r    ring registers                 see below
===============  ====================  =======  ======================

Stream s is the stream_t value (0 L1, 1 E5, 2 E5L, 3 E5U). Ring r is the
ring_id_t value (0 dump, 1 measurement, 2 symbol, 3 acquisition, 4 decoded
frame).

================  =========  ==================================================
Register          Bits       Field
================  =========  ==================================================
BUILD             7:0        L1_CHANNELS
BUILD             15:8       E5_CHANNELS
BUILD             19:16      LANES
BUILD             23:20      RECORD_INPUTS
CTRL              0          ENABLE, the block enable sent to the other units
E5_MODE           0          MODE (e5_mode_t)
CMD_STATUS        0          OUTSTANDING, a channel command awaits its answer
CMD_STATUS        2:1        OP of the last command (ctl_op_t: 0 commit, 1 start, 2 stop)
CMD_STATUS        10:4       CHANNEL of the last command
CMD_STATUS        15:12      ERROR of the last command or E5 mode write
IF_RATE_LO(s)     31:0       IF offset rate bits 31:0
IF_RATE_HI(s)     15:0       IF offset rate bits 47:32
LATE_COUNT        31:0       late chunks, from the scheduler
OVERRUN_COUNT     31:0       ring overruns, from the ring
REFUSED_COUNT     31:0       refused commits, starts, stops and E5 mode writes
FE_STATUS         0          CONFIGURED, the front end holds the core's settings
FE_STATUS         1          MODE, the E5 mode in force in the front end
L1_DROP_COUNT     31:0       L1 samples discarded at the intake
E5_DROP_COUNT     31:0       E5 samples discarded at the intake
STREAM_COUNT_LO   31:0       samples written to stream s since its start, bits 31:0
STREAM_COUNT_HI   9:0        the same count, bits 41:32
STREAM_COUNT_HI   31         RUNNING, stream s has started and not stopped
STREAM_ORIGIN_LO  31:0       receiver tick of the stream's sample 0, bits 31:0
STREAM_ORIGIN_HI  31:0       the same tick, bits 63:32
IRQ_*             15:0       one bit per irq_cause_t value
================  =========  ==================================================

An IF rate takes effect as a whole when its HI register is written. A write
of IF_RATE_LO is held and sent to the scheduler together with the next
IF_RATE_HI write of that stream. IF_RATE_LO reads the rate in use.

A write to E5_MODE is refused while ``e5_active`` (some E5 channel is active)
or ``snapshot_active`` is high. A refused write keeps the mode, sets
CMD_STATUS.ERROR to CFG_ERR_E5_MODE, counts in REFUSED_COUNT and raises
IRQ_CFG_ERROR. It is answered OKAY. An accepted write that changes the mode
drives ``e5_mode`` and pulses ``e5_mode_change`` for one cycle. When a refused
E5 mode write and a command answer set CMD_STATUS.ERROR in the same cycle,
the answer is kept. The counters wrap at 2^32.

Interrupts
^^^^^^^^^^

IRQ_RAW holds one bit per cause, set by the cause's event whatever
IRQ_ENABLE holds. IRQ_STATUS reads IRQ_RAW AND IRQ_ENABLE. Writing 1 to an
IRQ_STATUS bit clears that bit of IRQ_RAW, enabled or not. An event in the
same cycle as the clearing write of its bit leaves the bit set. ``irq`` is
high while IRQ_STATUS is not zero.

===  ====================  ====================================================
Bit  Cause                 Event
===  ====================  ====================================================
0-3  IRQ_<ring>_RING       the ring's WR_INDEX advanced
4    IRQ_RECORD_DROP       a record of any ring was dropped
5    IRQ_AXI_ERROR         a ring stopped on an error response
6    IRQ_OVERRUN           ``irq_event[6]`` from the ring unit
7    IRQ_LATE              ``irq_event[7]`` from the scheduler
8    IRQ_CFG_ERROR         a command or E5 mode write was refused, or
                           ``irq_event[8]`` (the decoder refused a stream
                           commit)
9    IRQ_LOCK              ``irq_event[9]`` from the loop
10   IRQ_STREAM_RESTART    ``irq_event[10]`` from the scheduler
11   IRQ_ACQ_DONE          ``irq_event[11]`` from acquisition
12   IRQ_COAST_TIMEOUT     ``irq_event[12]`` from the loop
13   IRQ_TIME_MARK         ``irq_event[13]`` from measurement
14   IRQ_DEC_RING          the decoded-frame ring's WR_INDEX advanced
15   IRQ_DEC_DROP          ``irq_event[15]`` from the decoder
===  ====================  ====================================================

Bits 0 to 5, 8 and 14 of ``irq_event`` are also ORed into their causes. A
decoder refusal raises IRQ_CFG_ERROR only. It is latched in the decoder's
DEC_ERROR and is not counted in REFUSED_COUNT or CMD_STATUS.

Host ring registers
^^^^^^^^^^^^^^^^^^^

Ring r occupies 0x100 + 0x40r to 0x13F + 0x40r.

======  ============  ======  =====  ==========================================
Offset  Name          Access  Reset  Bits
======  ============  ======  =====  ==========================================
0x00    BASE_LO       RW      0      31:12 base address bits 31:12
0x04    BASE_HI       RW      0      7:0 base address bits 39:32
0x08    SIZE          RW      12     4:0 log2 of the ring size in bytes
0x0C    WR_INDEX      RO      0      31:4 byte offset of the next record
0x10    RD_INDEX      RW      0      31:4 byte offset read by software
0x14    CTRL          RW      0      0 ENABLE, 1 REARM (write 1, reads 0)
0x18    STATUS        RO      0      0 STOPPED, 2:1 RESP, 3 BUSY
0x1C    DROP_COUNT    RO      0      records dropped
0x20    RECORD_COUNT  RO      0      records delivered
======  ============  ======  =====  ==========================================

SIZE values below 12 are stored as 12. A write of BASE_LO, BASE_HI or SIZE
sets WR_INDEX, RD_INDEX and the issue pointer to zero. The base must be
aligned to the ring size: base address bits below SIZE are ignored, and the
address of byte offset x is the base with its low SIZE bits replaced by x.
RD_INDEX and WR_INDEX bits at or above SIZE are zero. STATUS.RESP is the
response that stopped the ring, and BUSY is high while a burst of the ring is
outstanding.

DMA master
~~~~~~~~~~

Records
^^^^^^^

A record arrives on an rb_record_if sink as consecutive beats, beat 0 holding
the rec_header_t in bits 63:0 and ``last`` on its final beat. Every input has
``ready`` equal to ``rst_n``, so no beat is accepted in reset and producers
never wait. Beats of one record need not be in consecutive cycles. A record
must have exactly ``length_beats`` beats (1 to 15). Every record of a ring has
the same length, a power of two, so no record crosses a 4 KB boundary. A
record that would cross one anyway is dropped and counted when it reaches the
head of the FIFO.

On beat 0 the record is admitted only if the ring's FIFO has room for
``length_beats`` beats, counting the beats still held for the current burst,
and holds fewer than FIFO_BEATS/4 whole records. Otherwise the whole record is
dropped and counted, and its remaining beats are discarded. A record whose
``ring`` field differs from its input number, or whose ``length_beats`` is
zero, is dropped the same way. An admitted record is stored beat for beat and
becomes visible to the writer when its last beat is stored.

Bursts
^^^^^^

Each ring's writer forms a burst from the whole records at the head of its
FIFO. Starting with an empty burst it adds the head record, one record per
cycle, while the burst stays at most 16 beats, does not cross the next 4 KB
boundary of the ring offset and fits in the ring's free space. The burst is
ready when the next record does not fit or no whole record is waiting, and
it is issued once fewer than OUTSTANDING bursts of the ring are in flight.
A burst never holds part of a record. The free space is

   F = (RD_INDEX - P - 16) mod 2^SIZE

bytes, where P is the issue pointer, the offset at which the next burst
will be written. A ring with WR_INDEX equal to RD_INDEX is empty, so at most
2^SIZE - 16 bytes of it hold records, and a ring of 4 KB takes 31 records
of 128 bytes before software frees space. When the ring is full, records
wait in the FIFO, the FIFO fills, and later records are dropped at admission
and counted. Which records share a burst depends on arrival times and
backpressure, and software must not rely on it.

The rings are served round robin among those with a burst ready. Every burst
has AWID equal to its ring number, AWSIZE 4 (16 bytes), AWBURST INCR, AWCACHE
0011, AWPROT 000 and AWLEN the beat count less one, and the ring's issue
pointer then advances by the burst. W beats follow the order of the AW
requests, with WSTRB all ones. W data may precede its AW. ``m_axi_bready`` is
high whenever ``rst_n`` is high. Because the ring size is a power of two and
the base is aligned to it, a burst that ends at the ring's end leaves P at
zero.

Write index, errors and accounting
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Responses of one ID come back in order. For each response of ring r, in
issue order:

* In normal state with OKAY (or EXOKAY) the ring's WR_INDEX advances by the
  burst, RECORD_COUNT adds the burst's records and IRQ_<ring>_RING is
  raised.
* In normal state with SLVERR or DECERR the ring stops. STATUS.STOPPED is
  set, STATUS.RESP holds the response, DROP_COUNT adds the burst's records
  and IRQ_AXI_ERROR is raised. WR_INDEX keeps the failed burst's offset.
* In stopped state every response, OKAY or not, adds its burst's records to
  DROP_COUNT. WR_INDEX does not move.

While a ring is stopped or disabled its writer issues nothing. It takes the
records from its FIFO as they become whole and drops them, counting each in
DROP_COUNT. Records admitted meanwhile are dropped the same way. Each dropped
record raises IRQ_RECORD_DROP.

Writing REARM to a stopped ring with no burst outstanding clears STOPPED and
RESP and sets the issue pointer to WR_INDEX, so writing resumes at the failed
burst's offset. A REARM to a stopped ring with a burst outstanding is
refused with SLVERR, and to a ring that is not stopped it has no effect.
Clearing ENABLE stops new bursts, and bursts in flight finish and are
accounted as above.

Every record presented to input r with ``rst_n`` high is therefore counted
exactly once, in RECORD_COUNT(r) when its burst was answered OKAY in normal
state, or in DROP_COUNT(r), or it is still in the FIFO or in flight. Records
of one input that are delivered reach their ring in the order they arrived.

Channel registers
~~~~~~~~~~~~~~~~~

Channel c occupies 0x10000 + 0x100c to 0x100FF + 0x100c.

======  ==========  ======  =================================================
Offset  Name        Access  Contents
======  ==========  ======  =================================================
0x00    CFG0-CFG15  RW      shadow chan_cfg_t, CFGk holds bits 32k+31:32k
0x40    COMMIT      WO      any write commits the shadow
0x44    START       WO      any write starts the channel
0x48    STOP        WO      any write stops the channel
0x4C    STATUS      RO      channel state
0x50    NEXT_CHUNK  RO      the next chunk the channel will process
0x80    START0-15   RW      start parameters, see below
======  ==========  ======  =================================================

The shadow and the start parameters live in a RAM that is cleared after
reset. An access to them waits until the clear has finished (at most 512
cycles after reset). chan_cfg_t is the packed structure of rb_pkg, lane_cfg_t
in bits 255:0 and loop_cfg_t in bits 511:256. The header lists the position
of each field.

START0 to START7 hold an nco_state_t (STARTk is bits 32k+31:32k). START8 is
the start chunk, START9 the carrier rate, START10 the code rate, and START11
to START14 hold the lfsr_states_t (112 bits, START11 bits 31:0 being its bits
31:0). START15 is reserved.

===========  ======  =========================================================
Register     Bits    Field
===========  ======  =========================================================
STATUS       0       ACTIVE
STATUS       1       BUSY, a lane holds the channel
STATUS       2       UPDATE_PENDING
STATUS       3       COMMIT_PENDING, as the scheduler reports it
STATUS       4       START_PENDING
STATUS       6:5     GENERATION
STATUS       8       OUTSTANDING, this channel's command awaits its answer
STATUS       15:12   ERROR of the channel's last command (cfg_err_t)
NEXT_CHUNK   31:0    next chunk number
===========  ======  =========================================================

Commands
^^^^^^^^

COMMIT, START and STOP are sent to the scheduler over rb_ctl_if, one at a
time for the whole block. A command write waits until the previous command
has been answered and the new request has been taken (``req_ready``), then
completes OKAY. The answer latches its cfg_err_t into the channel's
STATUS.ERROR and into CMD_STATUS. A non-zero answer counts in REFUSED_COUNT
and raises IRQ_CFG_ERROR.

A commit reads the channel's shadow at the COMMIT write, so later shadow
writes cannot change it. It is sent only if every check below passes.
Otherwise it is refused locally: nothing is sent, and the lowest code among
the failing checks is latched, counted and raised as for a scheduler
answer.

=================  ========================================================
Error              Check fails when
=================  ========================================================
CFG_ERR_CODE_LEN   code_len < 511 (including 0)
CFG_ERR_TAP_OFF    el_off > 2048, vel_off > 2048 or vel_off < el_off
CFG_ERR_ALTBOC_EL  altboc = 1 and el_off > 168 (E-L spacing over 0.33 chip)
CFG_ERR_INT_LEN    int_len = 0
CFG_ERR_SEC        sec(i).base + sec(i).len > 2048 for any of the four codes
CFG_ERR_SYM        sym_per_chip = 0, or split = 1 with lobe_ratio = 0
CFG_ERR_STREAM     c < L1_CHANNELS and (sideband_sel = 1 or altboc = 1)
CFG_ERR_SYNC       sym.mode = 3, int_len not a divisor of N0 with sym.mode
                   other than 0, or int_len not a divisor of N1 with
                   split = 1, sym.lobes = 1 and sym.mode = 2, where N is
                   the length field and 0 stands for 32
=================  ========================================================

A start sends the channel's start parameters as read at the START write,
and a stop sends the channel only. The scheduler makes its own checks and
answers with their outcome.

The host keeps one bit per channel, driven on ``chan_four_quad``, that is
set when the channel's committed ``pll_type`` is PLL_FOUR_QUAD. It takes the
``pll_type`` of a commit in the cycle after the scheduler answers that commit
with CFG_OK, so a commit refused by a check or by the scheduler leaves it
unchanged, and starts and stops never change it. Every bit is 0 after reset.
The decoder reads it to check streams that take their polarity from the
secondary code.

A CFGk write is refused with SLVERR, and the shadow kept, while the channel's
commit is pending. The commit is pending from the COMMIT write until it has
been answered, and after that while the scheduler reports COMMIT_PENDING.
A commit refused by a check is never pending. START and STOP do not affect
the shadow, and START parameter writes are always taken.

Memory windows
~~~~~~~~~~~~~~

=================  =================  =========  ====================================
Range              Memory             Target     256-bit word address
=================  =================  =========  ====================================
0x20000-0x3FFFF    code RAM           0          offset bits 16:5 (register k holds
                                                 code bits 32k+31:32k)
0x40000-0x47FFF    secondary memory   1          channel c at 0x40000 + 0x100c,
                                                 word 8c + offset bits 7:5
0x48000-0x487FF    code slots         2          slot s at 0x48000 + 0x20s, word s,
                                                 code_slot_t in bits 140:0
=================  =================  =========  ====================================

A slot word holds one ``code_slot_t``, whose fields are defined in the
code generation section of the interface specification:

========  ===============
Bits      Field
========  ===============
140       ``source``
139:120   ``ram_base``
119:106   ``length``
105:102   ``lfsr_len_a``
101:98    ``lfsr_len_b``
97:84     ``taps_a``
83:70     ``taps_b``
69:56     ``init_a``
55:42     ``init_b``
41:28     ``out_a``
27:14     ``out_b``
13:0      ``short_len_a``
========  ===============

The three windows are written through one staging register of eight 32-bit
words, a target and a word address. A window write whose target and word
address differ from the staged ones first clears the eight words to zero
and takes the new target and address. The write then merges its strobed
bytes into word (offset bits 4:2). A write to word 7 sends the whole 256-bit
word over rb_mem_wr_if, completes once the code unit has taken it, and
clears the eight words. Words may be written in any order, and a word not
written since the last clear is sent as zero. A secondary window of a
channel at or above L1_CHANNELS + E5_CHANNELS is unmapped. The windows are
write-only and read as zero.

Reset
~~~~~

A core reset returns every register of this section to its reset value,
empties the record FIFOs and forgets every burst in flight. The counters
restart at zero, so records held at the reset are not counted. The AXI
interconnect is reset with the core, so no response of a burst
issued before the reset is expected afterwards. The ready outputs of both
AXI ports are low in every cycle in which the synchronized core reset is
low.

The valid outputs (``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``
and ``m_axi_wvalid``) are also cleared by the core reset pin itself
(``rst_pin_n``), before it is synchronized. They are therefore low at every
core clock edge from the first one at which ``core_rst_n`` is low, as AXI
requires of a master and a slave that are reset with their interconnect. The
registers behind them are held in reset by the synchronized reset until
after the pin rises, so the valids leave reset synchronously. A handshake
that the interconnect completes while the pin is low and the synchronized
reset is not yet low is forgotten with the rest of the state.

Ports
~~~~~

======================  =====  =================================================
Port                    Dir    Meaning
======================  =====  =================================================
clk, rst_n              in     core clock and synchronous reset
rst_pin_n               in     core reset pin before synchronization
s_axil_*                both   AXI4-Lite slave
m_axi_*                 both   AXI4 write master (no read channels)
ctl                     host   rb_ctl_if to the scheduler
chan_status             host   rb_chan_status_if to the scheduler
mem_wr                  host   rb_mem_wr_if to the code unit
unit_reg[N_REG_UNITS]   host   rb_reg_if, port u for unit u (reg_unit_t)
records[RECORD_INPUTS]  sink   rb_record_if, input i for ring i
e5_active               in     some E5 channel is active
snapshot_active         in     an acquisition snapshot runs
late_count              in     late chunk count
overrun_count           in     ring overrun count
irq_event[N_IRQ]        in     one-cycle cause events of the other units
enable                  out    CTRL.ENABLE
chan_four_quad[c]       out    channel c's committed pll_type is PLL_FOUR_QUAD
e5_mode                 out    E5_MODE.MODE
e5_mode_change          out    one-cycle pulse when the mode changes
if_rate[N_STREAMS]      out    IF offset rate per stream
irq                     out    interrupt, high while IRQ_STATUS is not zero
======================  =====  =================================================
