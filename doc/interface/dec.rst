Decoder
-------

The decoder (``rb_dec``) takes every item of the symbol link, scales each
symbol of a stream with decoding on to a 4-bit soft value and stores it in the
stream's region of the symbol memory. Per stream it finds frames, by a sync
pattern, by code 0's secondary index or by counting, and a complete frame
becomes a job in one queue. Jobs are taken one at a time in queue order. A
job's symbols are read through a deinterleaving address generator into the
job buffer, and its sections are then decoded in order, uncoded symbols as
hard decisions, codewords by the Viterbi engine (convolutional code, K = 7,
rate 1/2), the binary LDPC engine (layered min-sum) or the GF(64) LDPC
engine (layered min-max). Each section or
codeword leaves as one record on the fifth host ring. A continuous stream
(no frame) is decoded by the Viterbi engine in windows, with its path metrics
kept from one window to the next. The decoder never stalls the link. It
buffers four link items, enough for the three items of one update in
consecutive cycles (the synchronization unit sends one update in 20 cycles
at most), and stores a symbol by a read and a write of its memory word, so a
link that brings an item in every cycle for long overflows the buffer.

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
   * - ``symbols``
     - in
     - the symbol link (``rb_sym_if``, modport ``sink``)
   * - ``regs``
     - in
     - register bus from the host (``rb_reg_if``, modport ``unit``), unit
       ``REG_UNIT_DEC``
   * - ``record``
     - out
     - decoded-frame records to the host DMA (``rb_record_if``), ring
       ``RING_DEC``
   * - ``chan_four_quad``
     - in
     - one bit per channel, set while the channel's committed ``pll_type``
       is ``PLL_FOUR_QUAD``
   * - ``irq_drop``
     - out
     - one-cycle pulse for each frame dropped (interrupt ``IRQ_DEC_DROP``)
   * - ``irq_cfg_error``
     - out
     - one-cycle pulse for each refused stream commit (interrupt
       ``IRQ_CFG_ERROR``)

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Layout build
     - Meaning
   * - ``L1_CHANNELS``, ``E5_CHANNELS``
     - 48, 32
     - 4, 4
     - channels of the build
   * - ``MEM_WORDS``
     - 2,048
     - 256
     - symbol memory words of 64 symbols (131,072 and 16,384 symbols)
   * - ``JOBS``
     - 128
     - 16
     - job queue entries

Streams
~~~~~~~

A stream is a channel and a lobe. Stream ``s`` is channel ``ch`` for lobe 0,
and ``CHANNELS + ch - L1_CHANNELS`` for lobe 1 of an E5 channel, so a build
has ``STREAMS = CHANNELS + E5_CHANNELS`` streams (112 in the full build, 12 in
the layout build). A lobe 1 item of an L1 channel is ignored. Each stream has
its own settings (``STREAM_CFG`` and ``STREAM_REGION``), and the decoder
ignores every symbol of a stream whose ``enable`` is 0.

A stream is flushed by a flush item of its channel on the link (which
flushes both of the channel's streams) and by every write of its
``STREAM_CFG`` or ``STREAM_REGION`` that is not refused. A flush puts the
stream back to its state after reset: no alignment, no partial frame, the
write address and the symbol count at 0, the running mean unset, the frame
number at 0. It also drops the stream's jobs that have not finished their
copy into the job buffer (see jobs). The generation in a stream's records is
the ``gen`` of the frame's last symbol on the link.

Scaling
~~~~~~~

Each symbol's 24-bit link value ``v`` is scaled by the stream's running mean
``m`` of ``|v|`` (24 bits, unsigned). For the first symbol after a flush the
mean used is ``|v|`` itself and ``m`` is set to ``|v|``. For every later
symbol the mean used is ``m``, and afterwards

``m = m + ((|v| - m) >>> 4)``

with the difference taken signed and the shift arithmetic (rounding toward
minus infinity). With ``k`` the position of the highest set bit of the mean
used (``k = 0`` for a mean of 0 or 1), the weight ``w`` is 3 when bit
``k - 1`` of the mean used is 1 and 4 otherwise (4 for ``k = 0``). The
magnitude is rounded to

``a = (2w|v| + 2^k) >> (k + 1)``

and the soft value is

``q = min(7, max(1, a))``, negated when ``v < 0``.

A soft value is never 0, and its sign is the hard decision of the symbol:
``h = 1`` when ``v < 0``. Positive soft values stand for bit 0 in every
decoder. A magnitude equal to the mean used maps to 4 to 6 before rounding.
The weight follows the bit below the top bit so that this range spans a
factor of 1.5 instead of 2.

Symbol memory and regions
~~~~~~~~~~~~~~~~~~~~~~~~~

The symbol memory holds ``MEM_WORDS`` words of 64 soft values (symbol ``i``
of a word in bits ``4i+3:4i``). ``STREAM_REGION`` gives a stream a circular
region of ``size`` words from word ``base``, ``R = 64 * size`` symbols. The
``n``-th symbol of the stream after a flush (``n`` from 0) is written at
region address ``w = n mod R``, which is symbol ``64 * base + w`` of the
memory. Regions of different streams should not overlap. The decoder does not
check this, and overlapping streams overwrite each other's symbols.

A frame is undecoded from its completion until its job has been copied into
the job buffer. Before a symbol is written at ``w``, the decoder checks the
stream's oldest undecoded frame: when ``w`` is that frame's first address,
the frame is dropped, counted in ``DEC_DROPS``, and ``irq_drop`` pulses. The
symbol is written whatever the check found, so the link never waits. The
region must hold a frame, the next frame's pattern, and the symbols that
arrive while the worst burst is decoded (see the latency figure in the
verification document).

Alignment and frames
~~~~~~~~~~~~~~~~~~~~

A stream's format (``STREAM_CFG.format``) names one of eight formats, shared
by all streams. ``F`` is the format's ``frame_len`` in symbols, and ``t``
counts the stream's symbols from 0 after each flush. The hard-decision
history ``hist`` holds the last ``L`` hard decisions (``L`` is
``pattern_len``), bit ``j`` being that of symbol ``t - L + 1 + j``. It
matches normally when ``hist`` equals the ``L`` low bits of ``pattern``, and
inverted when it equals their complement.

``align`` = ``ALIGN_NONE``
   Frame ``k`` is symbols ``kF`` to ``kF + F - 1``, never inverted.

``align`` = ``ALIGN_SECONDARY``
   The first symbol whose link ``sec_idx`` equals ``sec_start`` starts the
   first frame, and frames follow each other every ``F`` symbols without
   further checks. Frames are never inverted. Note that ``sec_idx`` is code
   0's index of the symbol's last epoch, so ``sec_start`` is ``N - 1`` for a
   frame that starts at index 0 with symbols of ``N`` epochs.

``align`` = ``ALIGN_PATTERN``
   The stream searches, confirms and stays aligned:

   1. Searching, at every symbol with ``t >= L - 1``: a normal match makes
      ``c = t - L + 1`` a candidate, not inverted. Otherwise, when the
      symbol's link ``polarity`` is 0, an inverted match makes ``c`` an
      inverted candidate.
   2. Confirming candidate ``c``: the symbols in between are not searched.
      At ``t = c + F + L - 1`` the history must match in the candidate's
      sense. Then frame ``c`` (symbols ``c`` to ``c + F - 1``) is complete
      and the stream is aligned with its next frame starting at ``c + F``,
      whose pattern was just seen. When ``pattern_len`` equals
      ``frame_len`` the confirming symbol also completes frame ``c + F``
      (step 3), whose job follows that of frame ``c``. Otherwise the
      stream searches again, and the same symbol is evaluated as in
      step 1.
   3. Aligned with a frame starting at ``S``: at ``t = S + L - 1`` (except
      for the frame whose pattern confirmed the alignment) the history is
      checked in the alignment's sense. A match clears the miss count. A
      miss counts one and marks the frame ``pattern_missed``. When the
      count reaches ``miss_limit`` (never when it is 0) the alignment is
      lost, counted in ``DEC_LOST``, the frame is abandoned without a
      record, and the same symbol is evaluated as in step 1. At
      ``t = S + F - 1`` frame ``S`` is complete and the next frame starts at
      ``S + F``.

A complete frame becomes a job, in the order of completion over all
streams, carrying the stream, the frame number (0 for the stream's first
frame after a flush), whether it is inverted, whether the link's
``polarity`` was 1 for its last symbol, and the link ``index`` of its last
symbol. In an inverted frame every soft value is negated and every hard
decision complemented before use.

Sections
~~~~~~~~

A frame's symbols are split into up to three sections in order
(``sections`` gives the count), starting with the frame's first symbol.
Symbols after the last section are not used.

``SECTION_UNCODED``
   ``length`` symbols (1 to 768), passed to the host as their hard
   decisions.

``SECTION_INTERLEAVER``
   ``rows * columns`` symbols (at most 2,048) of a block interleaver that
   holds one codeword, or two when ``two`` is 1. Symbol ``a`` of the
   section is at row ``a / columns``, column ``a mod columns`` when
   ``by_columns`` is 0 (written by rows), and at row ``a mod rows``, column
   ``a / rows`` when it is 1 (written by columns). The read order is column
   by column (row 0 to ``rows - 1`` within a column) for a section written
   by rows, and row by row (column 0 to ``columns - 1`` within a row) for
   one written by columns. One codeword takes the symbols in read order.
   With two codewords and ``mask_split`` 0, codeword 0 takes the first
   ``split[11:0]`` symbols in read order and codeword 1 the rest. With
   ``mask_split`` 1, codeword 1 takes the symbols of the rows whose bit of
   ``split`` is 1 and codeword 0 those of the other rows, each in read
   order (``rows`` at most 64). Codeword ``j`` is decoded with code
   ``code0`` or ``code1``. The host sets each codeword's share equal to its
   code's length in symbols (``6n`` for a GF(64) code). The decoder does not check this, and a
   codeword with another share decodes unspecified values.

``SECTION_CONTINUOUS``
   The only section of a continuous format (see continuous streams).

Convolutional code
~~~~~~~~~~~~~~~~~~

The encoder has constraint length 7 and rate 1/2. Its state after input bit
``b(t-1)`` is ``st = b(t-1) * 32 + b(t-2) * 16 + ... + b(t-6)``. Input bit
``b(t)`` forms ``r = 64 * b(t) + st``, the outputs are
``o0 = parity(r & g0) ^ inv0`` and ``o1 = parity(r & g1) ^ inv1``, sent in
that order, and the next state is ``r >> 1``. The polynomials 171 and 133
(octal) are ``g0 = 0x79`` and ``g1 = 0x5B``.

The Viterbi engine minimizes a path cost. A branch whose outputs are
``(o0, o1)``, for soft values ``(q0, q1)``, costs
``c(q0, o0) + c(q1, o1)`` with ``c(q, 0) = max(-q, 0)`` and
``c(q, 1) = max(q, 0)``. Path metrics ``M`` are 13 bits, unsigned, and never
overflow within the limits below. A step updates every state ``n`` from the
two candidates ``x = 0, 1``: ``r = 2n + x``, predecessor ``p = r mod 64``,
and

``M'(n) = min over x of M(p) + cost(r)``

with the decision ``d(n) = x`` of the smaller sum, ``x = 0`` on a tie.
Traceback from state ``n`` at a step gives that step's bit ``n >> 5`` and
the state before it, ``(2n + d(n)) mod 64``.

A block codeword of a code with ``k`` information bits (the code's
``columns`` field, 1 to 506) has ``2(k + 6)`` symbols, the encoding of the
``k`` bits followed by six zero tail bits from state 0. Decoding starts with
``M(0) = 0`` and every other metric 128, runs ``k + 6`` steps, traces back
from state 0, and gives bits ``b(0)`` to ``b(k-1)``. Its status ``cost`` is
``M(0)`` after the last step.

Continuous streams
~~~~~~~~~~~~~~~~~~

A format with ``continuous`` 1 has one ``SECTION_CONTINUOUS`` section whose
``code0`` is a convolutional code, ``align`` none or secondary, and an even
``frame_len = 2W`` (``W`` from 65 to 448 bits). ``D = 64`` is the traceback
depth. ``S0`` is 0 for ``ALIGN_NONE``, and the first symbol whose
``sec_idx`` equals ``sec_start`` for ``ALIGN_SECONDARY``, which fixes the
pair phase (the first symbol of a bit). Window ``k`` starts at symbol
``S0 + 2Wk``. Its job is made when symbol ``S0 + 2Wk + 2W + 2D`` arrives,
and its record carries the link ``index`` of symbol ``S0 + 2Wk + 2W - 1``.
Undecoded windows are protected in the region from their start symbol.

The stream keeps a pair phase ``ph`` (0 after a flush) and 64 saved metrics.
Window ``k`` pairs symbols ``S0 + 2Wk + ph + 2i`` and
``S0 + 2Wk + ph + 2i + 1`` into step ``i`` for ``i = 0`` to ``W + D - 1``.
Window 0, and the first window after a slip, starts with every metric 0,
and any other window with the saved metrics. After step ``W - 1`` the
window's ``cost`` is the smallest metric, and the saved metrics become
every metric minus the cost (at most 84, so seven bits hold them). After the
last step the engine traces back from the state with the smallest metric
(the lowest state on a tie) and gives the bits of steps 0 to ``W - 1``.
The bits therefore equal those of a decode of the unbroken stream that
decides each window's bits with a traceback of at least ``D`` steps.

With ``ALIGN_NONE`` the pair phase is found by the metric margin. A window
whose ``cost`` exceeds the format's ``slip_cost`` is poor. After
``slip_windows`` poor windows in a row (never when 0) the stream slips: the
phase toggles, the poor count and the saved metrics clear, the slip is
counted in ``DEC_SLIPS``, and the next window's record is flagged
``slip``. A window that is not poor clears the poor count. The phase is
reported in every window's record.

Binary LDPC
~~~~~~~~~~~

A binary code has ``n`` columns (``columns``, at most 1,200) and ``m`` rows
(``rows``, at most 600, below ``n``). Its parity-check matrix is a list of
entries in the code memory from entry ``base``, row 0 first. An entry holds
a column, and ``last`` marks the last entry of a row. A row has at most 32
entries and names no column twice. The codeword is ``n`` soft values in its
share's order, and the information bits are columns 0 to ``k - 1`` with
``k = n - m`` (at most 768).

The decoder keeps a posterior ``P(j)`` per column, 8 bits signed and
saturated to -127 to 127, and a message ``E(e)`` per entry, 6 bits signed.
It starts with ``P(j) = 4q(j)`` and every ``E(e) = 0``. The factor of 4
gives the normalization in step 3 a resolution finer than one soft-value
step, which it would not have for magnitudes below 4. An iteration takes
rows 0 to ``m - 1`` in order, and for row ``r`` with entries ``e`` on columns
``j(e)``:

1. ``Q(e) = sat(P(j(e)) - E(e))`` to -127 to 127, ``a(e) = min(|Q(e)|, 31)``,
   and ``s(e) = 1`` when ``Q(e) < 0``.
2. ``min1`` is the smallest ``a(e)`` and ``e1`` the first entry in list
   order that has it. ``min2`` is the smallest ``a(e)`` of the other entries
   (31 when there is none). ``S`` is the parity of every ``s(e)``.
3. For each entry, ``u = min2`` for ``e1`` and ``min1`` otherwise,
   ``v = u - (u >> 2)``, ``E(e)`` becomes ``v`` when ``S ^ s(e)`` is 0 and
   ``-v`` otherwise, and ``P(j(e)) = sat(Q(e) + E(e))``.

After each iteration the hard decisions ``h(j) = 1`` when ``P(j) < 0`` are
checked against every row. A zero syndrome ends the codeword with
``syndrome_zero`` 1 and ``iterations`` the count so far. Otherwise decoding
ends after ``iter_limit`` iterations with ``syndrome_zero`` 0, counted in
``DEC_FAILS``. Either way the record holds ``h(0)`` to ``h(k - 1)``.

GF(64) LDPC
~~~~~~~~~~~

The field is GF(64) with the primitive polynomial ``x^6 + x + 1``. An element
is a 6-bit number whose bit ``i`` is the coefficient of ``a^i``, with ``a``
the root of the polynomial, so addition is the exclusive or. A code has
``n`` field symbols (``columns``, at most 200) and ``m`` rows (``rows``,
below ``n``, at most 100), and ``k = n - m`` information symbols (at most
128). Its parity-check matrix is a list in the code memory as for a binary
code, each entry holding a column and a non-zero coefficient ``c(e)``. A row
has 2 to 8 entries and names no column twice, and a list has at most 512
entries. Row ``r`` requires the sum of ``c(e) * x(j(e))`` over its entries to
be 0. A list outside these rules decodes unspecified values, and the
codeword still ends after at most ``iter_limit`` iterations. A binary code
ignores the coefficient field.

The codeword is ``6n`` soft values in its share's order. Symbol ``j`` takes
soft values ``6j`` to ``6j + 5``, the first being its bit 5 and the last its
bit 0. Its channel cost for each of the 64 values ``x`` is

``L(j, x) = sum over i of |q(6j + i)| * [bit 5 - i of x differs from h(6j + i)]``

where ``h = 1`` for a negative soft value and 0 otherwise, so ``L`` is 0 to
42 and 0 at the hard decisions. Every vector below holds one value for each
field element, 6 bits unsigned, a smaller value meaning a likelier element.

The decoder keeps a posterior vector ``P(j)`` per column and a message
vector ``R(e)`` per entry. It starts with ``P(j) = L(j)`` and every ``R(e)``
all zero. An iteration takes rows 0 to ``m - 1`` in order, and for row ``r``
with entries ``e`` on columns ``j(e)``:

1. ``T(x) = P(j(e), x) - R(e, x)``, and ``Q(e, x) = min(T(x) - t, 63)``
   with ``t`` the smallest ``T(x)``.
2. ``U(e, y) = Q(e, x)`` for ``y = c(e) * x``.
3. ``V(e, y)`` is the smallest, over every choice of ``y(i)`` for the row's
   other entries ``i`` whose exclusive or is ``y``, of the largest
   ``U(i, y(i))`` (the min-max rule).
4. ``R(e, x) = V(e, c(e) * x)``, and with ``S(x) = Q(e, x) + R(e, x)`` and
   ``s`` the smallest ``S(x)``, ``P(j(e), x) = min(S(x) - s, 63)``.

Differences and sums are exact before the limit of 63 is applied, so
``T(x)`` is -63 to 63 and ``T(x) - t`` and ``S(x) - s`` reach 126. Step 4 of
an entry uses the ``Q`` of step 1 of the same entry, and steps 1 to 4 take
every entry of the row before the next row starts. The minimum and
maximum are exact, so ``V`` does not depend on the order in which the other
entries are combined.

The hard decision ``d(j)`` is the smallest ``x`` with ``P(j, x) = 0``. After
each iteration every row is checked with the hard decisions and the field's
product. A zero syndrome ends the codeword with ``syndrome_zero`` 1 and
``iterations`` the count so far. Otherwise decoding ends after
``iter_limit`` iterations with ``syndrome_zero`` 0, counted in
``DEC_FAILS``. Either way the record holds ``6k`` bits, bit ``6j + i`` being
bit ``5 - i`` of ``d(j)`` for ``j`` from 0 to ``k - 1``, in the order of the
soft values.

Jobs
~~~~

The queue holds ``JOBS`` jobs. A frame that completes while it is full is
dropped, counted in ``DEC_DROPS``, and ``irq_drop`` pulses, and its frame
number is used up. A job dropped by an overwrite or a flush keeps its entry
until it reaches the head, so it counts toward a full queue. Jobs are taken
one at a time in queue order. A job first copies its frame's symbols into
the job buffer through the deinterleaving address generator, reading the
stream's region from the frame's first address. The copy of a job is
abandoned, with nothing written for it, when the job's stream was flushed
after the job was made (counted in ``DEC_FLUSHED``) or when a symbol
overwrites the frame during the copy (counted in ``DEC_DROPS`` with
``irq_drop``). Once the copy ends the job is decoded and written whatever
happens to its stream, so every complete frame ends in exactly one set of
records or one count. The job's sections are then decoded in order, and
each uncoded section, codeword and continuous window gives one record, the
frame's parts in order. The records of a stream, and of a channel, leave in
job order.

Records
~~~~~~~

A decoded-frame record is 8 beats on ring ``RING_DEC`` whatever its bit
count, because every record of a host ring must have one power-of-two
length (see the host section). The header carries ``rec_type`` 5, the
channel, the generation, the length and the channel's ``seq``, which counts
the records of both of its streams from 0 after each reset. A gap in ``seq``
means a record was dropped at the ring and counted there.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
     - Meaning
   * - 0
     - 63:56
     - ``flags``
     - bit 0 lobe, bit 1 last part of the frame, bit 2 inverted, bit 3
       polarity known, bit 4 ``pattern_missed``, bit 5 pair phase, bit 6
       ``slip``, bit 7 continuous
   * - 0
     - 105:64
     - ``last_index``
     - link ``index`` of the frame's last symbol (of a window, see
       continuous streams)
   * - 0
     - 109:106
     - ``part``
     - part index in the frame, from 0
   * - 0
     - 111:110
     - ``kind``
     - 0 uncoded, 1 convolutional, 2 binary LDPC, 3 GF(64) LDPC
   * - 0
     - 127:112
     - ``frame``
     - frame number of the stream (window number of a continuous stream),
       from 0 after each flush, wrapping
   * - 1
     - 9:0
     - ``bits``
     - number of data bits
   * - 1
     - 12
     - ``codeword``
     - codeword 0 or 1 of an interleaver section
   * - 1
     - 15:13
     - ``format``
     - the stream's format
   * - 1
     - 17:16
     - ``section``
     - section index
   * - 1
     - 32
     - ``syndrome_zero``
     - LDPC: the syndrome was zero
   * - 1
     - 37:33
     - ``iterations``
     - LDPC: iterations run
   * - 1
     - 63:48
     - ``cost``
     - convolutional: the status cost, saturated to 65,535
   * - 2 on
     - 
     - data
     - bit ``i`` of the part at bit ``i mod 128`` of beat ``2 + i / 128``,
       in order (hard decisions in symbol order, information bits from
       ``b(0)`` or column 0); unused bits and beats are zero

Every field not named is zero.

Registers
~~~~~~~~~

The decoder answers byte offsets ``0x06000`` to ``0x06FFF`` (word address
``w`` below) and the code memory window ``0x50000`` to ``0x57FFF``, which the
host passes as word addresses ``0x8000 + entry``. Registers reset to zero.
The code memory is not cleared by a reset.
Reserved bits read as zero. A write to a read-only register is ignored. An
address not listed is answered with an error.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``DEC_INFO``
     - RO
     - 7:0 ``STREAMS``, 19:8 ``MEM_WORDS``, 27:20 ``JOBS`` (256 reads 0)
   * - ``0x001``
     - ``DEC_ERROR``
     - RO
     - 3:0 the code of the last refused commit, 14:8 its stream
   * - ``0x002``
     - ``DEC_FRAMES``
     - RO
     - jobs whose records were all handed to the ring
   * - ``0x003``
     - ``DEC_DROPS``
     - RO
     - frames dropped by an overwrite or a full queue
   * - ``0x004``
     - ``DEC_FLUSHED``
     - RO
     - complete frames dropped by a flush
   * - ``0x005``
     - ``DEC_LOST``
     - RO
     - alignments lost
   * - ``0x006``
     - ``DEC_FAILS``
     - RO
     - LDPC codewords ended at the limit
   * - ``0x007``
     - ``DEC_SLIPS``
     - RO
     - pair-phase slips
   * - ``0x040 + 16f + i``
     - ``FORMAT[f]``
     - RW
     - format ``f`` (0 to 7), words ``i`` below
   * - ``0x0C0 + 4d + i``
     - ``CODE[d]``
     - RW
     - code slot ``d`` (0 to 7), words ``i`` 0 to 2 below
   * - ``0x100 + 4s``
     - ``STREAM_CFG[s]``
     - RW
     - 0 ``enable``, 3:1 ``format``; a write commits the stream
   * - ``0x101 + 4s``
     - ``STREAM_REGION[s]``
     - RW
     - 10:0 ``base``, 27:16 ``size`` in words; a write commits the stream
   * - ``0x102 + 4s``
     - ``STREAM_STATUS[s]``
     - RO
     - 0 aligned, 1 inverted, 2 confirming, 7:4 miss count, 31:16 next
       frame number
   * - ``0x8000 + e``
     - ``CODE_MEM[e]``
     - RW
     - entry ``e`` (0 to 8,191): 10:0 column, 11 ``last``, 17:12 GF(64)
       coefficient

Counters are 32 bits and wrap. Format words (``i`` 3 and any unlisted word
read as zero and ignore writes):

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - 0
     - 1:0 ``align`` (0 none, 1 pattern, 2 secondary), 2 ``continuous``,
       15:4 ``frame_len`` (1 to 2,048), 20:16 ``pattern_len``, 25:24
       ``sections``, 31:28 ``miss_limit``
   * - 1
     - 23:0 ``pattern``
   * - 2
     - 10:0 ``sec_start``, 27:16 ``slip_cost``, 31:28 ``slip_windows``
   * - ``4 + 4j``
     - section ``j``: 1:0 ``kind`` (0 uncoded, 1 interleaver, 2
       continuous), 2 ``by_columns``, 3 ``two``, 4 ``mask_split``, 7:5
       ``code0``, 10:8 ``code1``, 23:12 ``length``
   * - ``5 + 4j``
     - section ``j``: 11:0 ``rows``, 27:16 ``columns``
   * - ``6 + 4j``, ``7 + 4j``
     - section ``j``: ``split`` bits 31:0 and 63:32

Code slot words:

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - 0
     - 1:0 ``code_type`` (0 none, 1 convolutional, 2 binary LDPC, 3 GF(64)
       LDPC), 8:2 ``g0``, 15:9 ``g1``, 16 ``inv0``, 17 ``inv1``
   * - 1
     - 10:0 ``columns`` (LDPC ``n``, convolutional ``k``), 25:16 ``rows``
   * - 2
     - 12:0 ``base``, 20:16 ``iter_limit``

Stream commits
~~~~~~~~~~~~~~

A write of ``STREAM_CFG`` or ``STREAM_REGION`` is checked with the stream's
other word. When the result has ``enable`` 1 and a check fails, the write is
refused: both words keep their values, the code and stream are latched in
``DEC_ERROR`` and ``irq_cfg_error`` pulses. The access itself is answered
OKAY. A write that is not refused is applied and flushes the stream. The
host sets the region with ``enable`` 0 and then enables the stream.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 1
     - ``DEC_ERR_REGION``
     - ``size`` 0, ``base + size`` above ``MEM_WORDS``, or ``64 * size``
       below ``frame_len + 192``
   * - 2
     - ``DEC_ERR_FORMAT``
     - the format is invalid (below)
   * - 3
     - ``DEC_ERR_POLARITY``
     - ``align`` is ``ALIGN_SECONDARY`` and the channel's
       ``chan_four_quad`` bit is 0

A format is invalid when ``frame_len`` is 0 or above 2,048, ``align`` is 3,
or:

* with ``continuous`` 0: ``sections`` is 0, a section has ``kind``
  continuous or 3, the sections' symbols exceed ``frame_len``, an uncoded
  section's ``length`` is 0 or above 768, an interleaver's ``rows`` or
  ``columns`` is 0 or ``rows * columns`` is above 2,048, ``mask_split`` is
  set with ``rows`` above 64, a codeword's code slot is of type none, a
  convolutional ``k`` is 0 or above 506, a binary code has ``columns`` 0 or
  above 1,200, ``rows`` 0, above 600 or not below ``columns``,
  ``columns - rows`` above 768, or ``iter_limit`` 0, or a GF(64) code has
  ``columns`` 0 or above 200, ``rows`` 0, above 100 or not below
  ``columns``, ``columns - rows`` above 128, or ``iter_limit`` 0;
* with ``continuous`` 1: ``align`` is pattern, ``sections`` is not 1,
  section 0 is not continuous, its ``code0`` slot is not convolutional, or
  ``frame_len`` is odd, below 130 or above 896;
* with ``align`` pattern: ``pattern_len`` is 0, above 24 or above
  ``frame_len``.

Format and code slot words and the code memory are not checked when written.
They must not be changed while an enabled stream uses them, and the result of
such a write is unspecified.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - link item and commit of the same stream in one cycle
     - the item is taken with the old settings, then the commit applies
   * - symbol write and job read of the symbol memory
     - the write goes first, and the read waits
   * - host access to the code memory and an LDPC read
     - the engine goes first, and the host access waits
   * - flush of a stream whose job is queued or in its copy
     - the job is dropped when it reaches the copy, or its copy is
       abandoned, counted in ``DEC_FLUSHED``
   * - flush of a stream whose job has finished its copy
     - the job is decoded and its records written
   * - flush item arriving within the front's pipeline latency of the end
       of a copy of the same stream
     - the job is either decoded or dropped and counted; a test spaces the
       two by at least 64 cycles
   * - symbol written on the first address of a frame in its copy
     - the copy is abandoned and the frame dropped, counted in
       ``DEC_DROPS``
   * - both streams of a channel complete a frame in one update
     - stream 0's job is queued first
   * - record that finds the ring's FIFO full
     - dropped whole at the ring and counted there, the frame's other
       parts are still written

A core reset returns the decoder to its reset state, with every stream
disabled and the queue empty. Nothing is offered on ``record`` while
``rst_n`` is low.
