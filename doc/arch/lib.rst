Wrappers
--------

Every RAM is an ``rb_ram_sp``. Up to 4,096 bits it is a flop array. Above
that it is tiled from the ASAP7 fakeram macros with the fewest macros that
fit the shape exactly, with a registered bank select, and a shape that
cannot be tiled stops elaboration. The macros have no write mask and a
one-cycle read.

``rb_sync_rst`` catches a reset pin pulse of any length in a first chain that
the pin clears at once, and a second chain makes both reset edges synchronous
to the domain. ``rb_sync_bit`` is the only place a flop may go metastable.

``rb_afifo`` and ``rb_hs_cross`` carry Gray-coded pointers and toggles across
the clocks. Both close their ports while either side is in reset. The write
or source side leads a request and acknowledge handshake, through
``rb_flush_lead`` and ``rb_flush_follow``, in which each side empties its own
pointers or toggles. A port reopens only after a whole round has completed
after the last reset of either side, so a reset pulse shorter than the
synchronizer latency still flushes both ends. The pointers are emptied by that
handshake rather than by the reset itself, because a pointer that jumped to
zero while the other side still trusted it would be read as a transfer.
