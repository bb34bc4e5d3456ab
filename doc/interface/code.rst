Code generation unit
--------------------

rb_code holds the code RAM, the 64 code slot descriptors and the secondary
memory, and serves chip windows to every lane and to the acquisition engine.
Each of these has its own chip port. A request names a window of whole 32-chip
beats of a pilot code and a data code from one start chip, and the port
returns the beats in order together with three secondary chips of each code
and the LFSR register states at one chosen chip. The codes themselves are
defined in the core section on code generation.

Unit parameters
~~~~~~~~~~~~~~~

=================  ==============================================================
Parameter          Meaning
=================  ==============================================================
``LANES``          lanes, chip ports 0 to LANES-1
``CHANNELS``       L1_CHANNELS + E5_CHANNELS, sizes the secondary memory
=================  ==============================================================

Chip port ``LANES`` serves the acquisition engine. ``CHIP_PORTS`` is
``LANES + 1``.

Ports
~~~~~

=======================  =====  ==============================================
Port                     Dir    Meaning
=======================  =====  ==============================================
clk, rst_n               in     core clock and synchronous reset
chip[CHIP_PORTS]         code   rb_chip_if from each lane and from acquisition
mem_wr                   code   rb_mem_wr_if from the host
=======================  =====  ==============================================

While ``rst_n`` is low and in the first cycle after it rises, every
``req_ready`` and the ``mem_wr`` ``ready`` are low. ``beat_valid`` is low from
the second cycle of a reset on. A reset abandons every window in progress, and
no beat of it is delivered afterwards. The code RAM, the slot descriptors and
the secondary memory are not cleared by a reset and keep what was last
written.

Requests
~~~~~~~~

A request is taken in the cycle in which ``req_valid`` and ``req_ready`` are
both high. ``req_valid`` must then stay high and the request fields stable
until it is taken. ``req_ready`` is high only while the port has no window in
progress, so a port holds one window at a time. It is high again in the cycle
of the window's last beat, so a new request can be taken in that cycle.

================================  ============================================
Field                             Meaning
================================  ============================================
``req_ch``                        channel whose secondary memory is read
``req_pilot_slot``                code slot of the pilot code
``req_data_slot``                 code slot of the data code
``req_data_en``                   the data code and its secondary chips are
                                  generated; when low the data beats and
                                  ``sec_data`` are zero and the data slot is
                                  not read
``req_start``                     chip index ``s`` of the window's first chip,
                                  below the pilot and the data code length
``req_beats``                     number of beats ``N``, 1 to 15, and 0
                                  for 16
``req_pilot_lfsr``                LFSR states ``{B, A}`` that output pilot
                                  chip ``s``
``req_data_lfsr``                 the same for the data code
``req_capture``                   chip index ``c`` whose LFSR states are
                                  returned; must lie inside the window
``req_pilot_sec_base``, ``_len``  pilot secondary code in the channel's
                                  secondary memory
``req_pilot_sec_idx``             pilot secondary index ``x``, below the length
``req_data_sec_*``                the same for the data code
================================  ============================================

The pilot and the data code of one request may have different lengths. Each
code's chips are taken modulo its own length, and the window may wrap past
the end of either code. A window of 16 beats (512 chips) can wrap twice on a
511-chip code. The capture index must lie inside the window of both codes
where both are LFSR codes.

The port does not check the fields. A start or secondary index at or above
its length, or a capture index outside the window, gives undefined beats and
states but never blocks the port or another port.

Beats
~~~~~

The port answers with exactly ``N`` cycles of ``beat_valid``, in beat order,
and ``beat_last`` is high with the last one. ``beat_valid`` is never stalled,
and the beats of one window need not come in consecutive cycles.

================================  ============================================
Signal                            Meaning
================================  ============================================
``beat_pilot[j]``, beat ``b``     pilot code bit of chip
                                  ``(s + 32b + j) mod L_pilot``
``beat_data[j]``, beat ``b``      data code bit of chip
                                  ``(s + 32b + j) mod L_data``, zero when
                                  ``req_data_en`` is low
``sec_pilot[2:0]``                pilot secondary bits of indices
                                  ``x - 1``, ``x`` and ``x + 1`` wrapped into
                                  ``[0, len)``; valid with the first beat
``sec_data[2:0]``                 the same for the data secondary code
``next_pilot_lfsr``               the pilot code's states ``{B, A}`` that
                                  output chip ``c``; valid with the last beat
``next_data_lfsr``                the same for the data code
================================  ============================================

Beat and secondary bits are code bits, so 0 stands for +1 and 1 for -1.
Secondary bits of a code whose length is 0 are 0. The LFSR states of a RAM
code, and of the data code when ``req_data_en`` is low, are zero. Outside the
cycles named above these outputs hold no defined value.

For an LFSR code the port steps the registers from the request's states as
the core section defines, from chip to chip of the window. At the end of the
code both registers restart from ``init_a`` and ``init_b``, and register A
also restarts whenever its step count within the epoch reaches a non-zero
``short_len_a``. The initial states are taken masked to their register
lengths. The port finds the step count of register A at chip ``s`` as ``s mod
short_len_a`` itself, so the request carries only the register states.

Host writes
~~~~~~~~~~~

The host writes whole 256-bit words over ``mem_wr``. A word is taken in the
cycle in which ``valid`` and ``ready`` are both high, and ``ready`` is low in
the cycle after each taken word, so at most one word is taken every two
cycles. The write reaches its memory in the cycle after it is taken.

============  ===========  ===================================================
``target``    ``addr``     Effect
============  ===========  ===================================================
CODE_RAM      0 to 4095    code RAM bits ``256 * addr`` to ``256 * addr + 255``,
                           bit ``a`` in data bit ``a mod 256``
SECONDARY     ``8c + w``   channel ``c`` secondary bits ``256w`` to
                           ``256w + 255``, bit ``j`` in data bit ``j mod 256``
SLOT          0 to 63      slot descriptor ``code_slot_t`` in data bits
                           140:0; bits 255:141 are ignored
============  ===========  ===================================================

Address bits above those listed are ignored. A secondary write of a channel
at or above ``CHANNELS`` and a write of target 3 are taken and discarded.

Where requests meet
~~~~~~~~~~~~~~~~~~~

Every memory has one access per cycle. The code RAM is interleaved by word
over 16 banks, word ``w`` in bank ``w mod 16``, and each bank, the slot
memory and the secondary memory arbitrate on their own.

========================================  ====================================
Requests                                  Outcome
========================================  ====================================
host write and port reads of one memory   the host write goes first; a read of
or bank in one cycle                      the written word in the same cycle
                                          is served after the write and
                                          returns the new data
host write of a code word that a window   each 256-bit read is served wholly
in progress uses                          before or wholly after the write, so
                                          a window can mix old and new words;
                                          software changes a code only while
                                          no active channel uses it
host write of a slot or secondary word    the port reads each slot once and
during a window                           each secondary chip once per
                                          window, before or after the write
several lane ports on one memory          served round robin among the lane
or bank                                   ports
acquisition port and a lane port on one   the lane port goes first
memory or bank
========================================  ====================================

The acquisition port is served only in cycles in which no lane port requests
the same memory or bank, so its latency has no bound while lane traffic
lasts. Lane traffic is bounded by one window per lane at a time.

Latency
~~~~~~~

Latency is counted in core cycles from the cycle in which the request is
taken. An LFSR code delivers one beat every four cycles (eight chips a cycle),
and a RAM code up to one beat a cycle once its words are read. With no other
port active, the unit testbench saw the first beat 12 cycles after the request
for an LFSR code without short cycle, 26 cycles for a short-cycled one (the
step count of register A at the start chip takes a 14-cycle remainder), and
16 to 20 cycles for a RAM code.

Under load, every read of a lane port waits for at most one grant to each
other lane port (seven in the full build) and a host write in every second
cycle. From these rules the last
beat of a 9-beat window of a lane port follows at most 210 cycles after the
request. In the unit testbench, with all nine ports starting 9-beat windows in
the same cycle during host writes, the longest was 86 cycles for a lane port
and 94 for the acquisition port.
