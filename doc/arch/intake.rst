Sample intake microarchitecture
-------------------------------

The intake is split at the clock boundary into ``rb_intake_fe`` on fe_clk and
``rb_intake_core`` on core_clk, joined by two ``rb_afifo`` instances (one per
band, 131 bits wide, eight groups deep) and two ``rb_hs_cross`` instances
(configuration forward, status back). ``rb_intake`` only instantiates and
connects them.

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
