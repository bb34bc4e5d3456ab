Viterbi engine microarchitecture
--------------------------------

``rb_dec_vit`` decodes one convolutional job at a time, a block codeword or
a continuous window, from the job buffer. It runs a forward pass of one
trellis step a cycle through 64 add-compare-select units, writes each step's
64 decisions into a survivor memory of 512 rows (``rb_ram_sp``, four
128 x 64 macros) and then traces back one row a cycle from the last step to
step 0. A job of ``s`` steps takes about ``2s + 17`` cycles from its start
to ``done_valid``. A new job is taken only while the engine is idle and out of
reset, in the cycle of ``done_valid`` at the earliest.

Forward pass
~~~~~~~~~~~~

The stages below advance together. Only the symbol queue can hold a step
back, and in practice it does so only at the start of a job.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - read
     - buffer word address issued from ``start_base / 8``, with at most one
       read in flight, and only while the queue holds 8 symbols or fewer
   * - queue
     - arriving word placed behind the symbols held (the first word shifted
       by ``start_base mod 8``), then the step's two symbols taken from the
       front
   * - pair
     - the two soft values registered
   * - branch
     - the four costs ``c(q0, o0) + c(q1, o1)`` formed, and each of the 128
       candidates ``r`` given the one of its outputs
   * - select
     - every state's two sums compared, ``x = 0`` kept on a tie, metrics
       and decisions registered
   * - write
     - the decisions written to the row of the step

The outputs ``(o0, o1)`` of every ``r`` are a 128-entry table formed from
the job's polynomials and inversions in the cycle after the start. The 13-bit
metrics are loaded at the start: 0 for state 0 and 128 for the others in a
block job, 0 everywhere for a window with ``start_zero``, and the saved 7-bit
metrics otherwise. Metrics are never normalized, because the specification
defines the cost and the saved metrics on the plain sums.

Minimum search
~~~~~~~~~~~~~~

A six-level tree of comparators (``rb_dec_vit_min``), one level a cycle,
gives the smallest of the 64 metrics and its state, the lower state on a
tie. A window job uses it twice. After step ``W - 1`` the metrics are also
copied into a snapshot register, and the tree's result gives the cost and
the saved metrics (snapshot minus cost). After the last step it gives the
state from which the traceback starts. The two uses are ``D = 64`` steps
apart, so they never meet in the tree. A block job skips the search, takes
``M(0)`` as its cost and traces back from state 0.

Traceback
~~~~~~~~~

Rows are read from step ``s - 1`` down to step 0, one a cycle, and each is
registered before use. The state register then moves to
``(2n + d(n)) mod 64`` with a 64-to-1 choice of the row's decision. The bit
of each step below ``bits`` leaves on the bit port in descending address
order, and ``done_valid`` pulses in the cycle after the bit of step 0.
``done_cost`` and ``done_metrics`` hold their values until the next start,
and a block job reports zero saved metrics.

Checks
~~~~~~

``rb_dec_vit_chk`` is bound to the engine.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - closed in reset
     - ``start_ready`` is low while ``rst_n`` is low
   * - start held
     - ``start_valid`` and the start fields stay unchanged until
       ``start_ready``
   * - job sizes
     - a block has ``steps = bits + 6`` with ``bits`` 1 to 506, a window
       ``steps = bits + 64`` with ``bits`` 1 to 448
   * - one job at a time
     - ``start_ready`` is low from a start until ``done_valid``, which is a
       single-cycle pulse inside a job
   * - bits
     - every address below ``bits`` exactly once, all before
       ``done_valid``, and buffer reads only inside a job
   * - symbol queue
     - never more than 16 symbols
   * - metric headroom
     - every metric at most 8,177, so that no sum wraps
   * - metric spread
     - at most 84 in a window job, and in a block job once six steps are
       done (at most 212 before)
   * - minimum search
     - the window cost is the smallest snapshot metric, and the traceback
       starts from the lowest state that holds the smallest final metric
   * - saved metrics
     - every saved metric at most 84, so that seven bits hold it

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/dec_vit``) drives the engine through a job
buffer model whose read data is random whenever no read was made the cycle
before. It checks the bits, the cost and the saved metrics of every job
against the decoder model, and checks that a job takes at most
``2s + 32`` cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``dec_vit_block``
     - 200 codewords of random ``k`` (1 to 506, with ``k`` = 1, 2, 114, 238
       and 506 always included), random or standard polynomials, random
       inversions and noise, random ``start_base``, and two codewords at the
       largest metrics, where every decision is a tie, some offered while
       the traceback before them runs
   * - ``dec_vit_window``
     - 200 windows of streams with random ``W`` (1 to 448), each window from
       the saved metrics of the one before or now and then from zero, the
       next job offered while the traceback runs
   * - ``dec_vit_reset``
     - 40 codewords and 40 windows, a reset in mid-job in 30% of them, the
       same job then offered in the first cycle after the reset
