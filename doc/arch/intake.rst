Sample intake microarchitecture
-------------------------------

The intake is split at the clock boundary into ``rb_intake_fe`` on fe_clk and
``rb_intake_core`` with ``rb_intake_regs`` on core_clk, joined by two
``rb_afifo`` instances (one per band, 131 bits wide, eight groups deep) and
two ``rb_hs_cross`` instances (configuration forward, status back).
``rb_intake`` only instantiates and connects them.

Front end
~~~~~~~~~

Each stream packer (``rb_intake_pack``) collects samples into a 64-bit shift
register with a 3-bit count and the tick of its first sample. The L1 band has
one packer. The E5 band has two, the first serving E5 or E5L and the second
E5U, because E5 and E5L never run together. A completed group goes into the
band's holding register, which drives the FIFO write port and is held until
the FIFO takes it. A sticky restart flag per packer is set by the front-end
reset, by a mode change and by a discarded group, and is cleared when a group
of that packer enters the holding register.

Conditioning chain
~~~~~~~~~~~~~~~~~~

Each band has one ``rb_intake_chain`` between its port and its packers. The
L1 chain serves one path. The E5 chain serves two (E5 or E5L, and E5U), and
every stage of it keeps one state set per path, selected by the path index
that travels with the sample. A stage reads its path's state, updates it and
writes it back in the same cycle, so samples of either path may follow each
other in any order at one per cycle. The chain is six registers deep: port
register, DC removal (``rb_intake_dc``), blanker (``rb_intake_blank``), two
notch filters (``rb_intake_notch``) and the requantizer. The packers stamp
each group with ``fe_tick`` less six, which is the tick of its first sample
at the port, because a reset or mode change empties the chain.

Each notch stage holds eight 16 x 16 multipliers. The pole product ``z s``
and the one-sample-late gradient ``y1 conj(s2)`` both come from registers
and end in a register after one add and a saturation, so each recursion
holds one multiplication. That path is about a third of the 12.2 ns fe_clk
period, so the recursions are not pipelined further. Pipelining them would
change the filter, because the state of a path must be complete before the
path's next sample, which can follow in the next cycle in full-band mode.

``rb_intake_agc`` works on the port register, beside the chain. Each path
has eight 16-bit bins, a high count and a window count, and the gain word
register that drives the path's ``agc_*_gain`` output. The window close adds
the error, shifts it and clamps the gain in one cycle.

The conditioning registers of the three paths (163 bits each) travel with
the tag and mode in the forward crossing, and the status of the three paths
(272 bits each) with the open flag and drop counts in the status crossing.
Unlike the tag, mode and counts, these parts have no source register. The
crossing's own hold register samples them from the register file or the
chain in the cycle it takes the word, which is already a one-cycle snapshot.
Beyond that hold register and the destination register, the front end keeps
its settings in force (489 bits) and the core side the status copy (816
bits), which ``STATUS_HOLD`` freezes. A preset write increments an 8-bit count per
filter, and the front end loads the preset when a word brings a count that
differs from the last one it received. In ``intake_regs`` a write reaches the
gain port 7 fe_clk cycles after it is answered, and the new gain reaches the
status copy 4 fe_clk cycles later, against the 32 that the specification
allows each way.

The tick counter and the drop counters are plain 64-bit and 32-bit
incrementers, well inside the 12.2 ns fe_clk period.

Configuration crossing
~~~~~~~~~~~~~~~~~~~~~~

Both crossings run continuously. Each side loads its outgoing word into a
register when the crossing takes the previous one, so the payload never
changes while the crossing holds it, and every word that arrives is at most
one round trip old. A round trip is about four fe_clk cycles plus four
core_clk cycles each way. The forward word is 5 bits (4-bit tag and mode).
The status word is 70 bits: open flag, 4-bit tag, mode and the two 32-bit
drop counts.

Core side
~~~~~~~~~

The core side holds the mode register and tag, latches the latest status and
compares its tag and mode with its own to form ``fe_configured``. A one-bit
``path_open`` register, cleared by reset and set by the first
``fe_configured``, gates the FIFO outputs. While it is clear the FIFO read
ports are drained and the group outputs show no valid.
