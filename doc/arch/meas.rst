Measurement unit microarchitecture
----------------------------------

``rb_meas`` has a small front-end part and a core part joined by three
handshake crossings (``rb_hs_cross``): the tick to the core, the time-mark
captures to the core, and the PPS configuration to the front end. The tick
crossing is always valid, so the core receives a new tick every round trip
of the crossing, about three fe_clk cycles. The unit holds no RAM.

.. list-table::
   :header-rows: 1

   * - Module
     - Clock
     - Contents
   * - ``rb_meas_fe``
     - fe_clk
     - PPS generator (next edge, 64-bit compare, width counter), time-mark
       synchronizer, edge detector, held capture and lost count, fresh flag
       of the tick word
   * - ``rb_meas_regs``
     - core
     - register port answered in the next cycle, known time ``K``, NEXT
       advance over two cycles, time-mark counters and the pending time-mark
       record, PPS configuration and its resend flag
   * - ``rb_meas_epoch``
     - core
     - due and late tests, epoch sequence, stream chunk and offset, member
       flags, job matching, bound counter, epoch record fields
   * - ``rb_meas_latch``
     - core
     - capture queue of four jobs and the ten-stage extrapolation pipeline
   * - ``rb_meas_rec``
     - core
     - record assembly, per-channel sequence numbers, beat output
   * - ``rb_meas``
     - both
     - crossings and the choice of the job a lane takes

Epoch sequence
~~~~~~~~~~~~~~

The due test subtracts NEXT from ``K`` in two 32-bit halves over two
cycles, and a third register stage decides. A change of NEXT holds the
decision for four cycles, which covers the two-cycle NEXT advance and the
subtraction. Taking an epoch then steps through five states:

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - Work
   * - LOCATE
     - 2
     - ``T - O_s`` for the four streams, low halves with borrow, then high
       halves; epoch number assigned
   * - CHUNK
     - 1
     - stream open flags, ``k_s`` and ``d_s`` by bit selection
   * - MEMBERS
     - 1
     - member flags: per channel a 4-to-1 chunk select and one 32-bit
       compare with the scheduler's next chunk; bound counter loaded
   * - COLLECT
     - until closed
     - job matching, ended channels, bound
   * - DRAIN, RECORD
     - until the latch is empty and the record is taken
     - the epoch record follows every channel record of the epoch

The member flags read the scheduler's flops directly, so the set is exactly
the one of the MEMBERS cycle. The scheduler's end pulse comes one cycle after
the event, with the first flags that show it, so a channel that ends in the
MEMBERS cycle is a member and is marked absent in the first COLLECT cycle.

A taken job is registered with its reference stream, its channel's member
flag and chunk are compared in the next cycle, and the outcome is applied
to the flags a cycle later, when a hit also pushes the job's fields into the
capture queue. The epoch counters add registered events, so neither the due
test nor the state decode sits in front of their carry chains. The offsets
of the instant from the stream origins are subtracted in every cycle and are
settled by the CHUNK state.

Extrapolation pipeline
~~~~~~~~~~~~~~~~~~~~~~

The pipeline advances as a whole whenever its output register is empty or
taken, so a record in progress stalls it and the queue fills instead.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - queue head register
   * - 2
     - 16 x 11 partial products of both rates with ``d``; alignment sums of
       the epoch count and secondary index
   * - 3
     - 43-bit products from the partial products (one 27-bit add each);
       alignment wraps
   * - 4
     - shift by one for two-tick streams
   * - 5
     - low-word adds of carrier and code phase
   * - 6
     - high-word adds with carries
   * - 7
     - code wrap test and reduction, epoch count and secondary index advance
   * - 8
     - fine delay low word
   * - 9
     - fine delay chip index
   * - 10
     - fine delay reduction into the code period; output register
