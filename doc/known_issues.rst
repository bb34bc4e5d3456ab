Known issues
============

Each line names a missing feature, a failing test, a missed target or a
weakness, with its reason. A release has none of the first two kinds.

Features not yet built
----------------------

None.

Failing tests
-------------

A failing test stays in the suite, marked as an expected failure in its
``tests.yaml`` entry, so that ``make test`` reports it without failing.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``dec_link_rate``, ``dec_unit_link_rate``
     - a symbol link that brings an item in every cycle overflows the
       decoder front's four-item link buffer (its checker fires and items
       are lost), because the front stores a symbol by a read and a write of
       its 256-bit word. The synchronization unit sends at most three items
       in consecutive cycles and one update in 20 cycles, which the front
       takes, so the failure needs a faster sender than the block has

Missed targets
--------------

None.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - decoder top-level tests drive the symbol link
     - a frame at real symbol rates (250 symbols of 4 ms for an I/NAV-like
       page, 1,800 of 10 ms for an L1C-like frame) is far beyond simulation
       time through the tracking path, so the ``dec_*`` top-level tests force
       rb_top's symbol link from the testbench and run everything else
       through the ports. The tracked cases with a four-quadrant or a Costas
       PLL are represented by the link's polarity bit and inverted symbols.
       The synchronization tests cover the link items from tracking
   * - decoder model without timing
     - the model decodes each job as soon as it is made, so the top-level
       cases space link items (8 to 24 idle cycles, and 0x4000 cycles before
       a flush or a commit in mid-frame) so that no copy is overtaken. The
       order of a flush and the end of a copy within the front's latency is
       left open by the specification and not tested
   * - decoder burst latency
     - ``dec_burst`` and ``dec_gf_burst`` (layout build) measure the
       latency of every record with the symbol link driven from the
       testbench. The full-size burst ``dec_burst_full`` (94.04 ms against
       200 ms) runs the decoder alone, not the top, with GF(64) frames on
       the 48 L1 streams and on lobe 0 of the 32 E5 channels, because
       regions for both lobes would need more than the 2,048 words of the
       symbol memory. A full-size burst of binary LDPC (L1C-like) frames
       was not run
   * - GF(64) codes of the tests
     - the top-level GF(64) cases use regular codes (4 entries a row, 2 a
       column) made by the model, and rows of 2 to 8 entries are reached
       only in the engine's unit testbench. ``dec_gf_faulty_sizes`` runs
       without the engine's checker, whose start and bit-count properties
       hold only for sizes within the specification's limits, and checks
       only that every faulty codeword ends with each bit given once
   * - GF(64) code memory reads stalled by a host write
     - the engine drops its read in a cycle in which a host write takes
       the code memory and repeats it, and the results of
       ``dec_gf_host_busy`` are compared bit for bit, but no test counts
       how many reads were repeated
   * - decoder cases not reached at the top level
     - a full job queue is reached only in the unit testbench
       (``dec_front_stalled``), and a record dropped at a full ring only
       for the rings in general (the host's ring tests and
       ``top_ring_full``)
   * - decoder ordering proof
     - ``make formal`` proves the job queue alone (order, nothing lost or
       duplicated beyond the counted drops, depth 24 with four entries),
       which holds the jobs of every engine alike. The proof was not
       extended to the job path: a bounded proof of ``rb_dec_job`` with
       free engines (parts in order, a record's kind from its code slot,
       one engine at a time, GF(64) parts waiting for their engine) was
       begun, but its harness did not pass in time and is not in the
       repository.
       Record order per stream, the GF(64) engine port and the end of
       every job in exactly one set of records or one count are checked by
       assertions in simulation (``rb_dec_chk``, ``rb_dec_job_chk``), not
       proved
   * - decoder region protection
     - the overwrite check compares a symbol write with the first address
       of every undecoded frame of the stream, which the simulation tests
       check; it is not proved
   * - decoder coverage list
     - the decoder's tests were added to ``dv/coverage_tests.yaml`` without
       a ranking run. Three testbenches run in the simulator but not in the
       coverage build, so they are left out of the coverage count with
       their reasons: ``dec_e5`` (in the coverage build the force that
       drives the symbol link loses one of two items sent in consecutive
       cycles), the job path's ``dec_job_*`` (its behavioural engines use
       threads forked and disabled in always blocks) and the register
       file's ``dec_regs_*`` (its coverage build did not finish compiling
       in 40 minutes). ``dec_burst``, ``dec_gf_burst`` and
       ``dec_burst_full`` are left out for their run time
   * - band limit of the model's test signals
     - the signals are sampled from ideal chips with no front-end filter, so
       at four or eight samples a chip the correlation against code delay
       is a staircase and the code discriminator is flat within an eighth
       or a sixteenth of a chip of the peak; the top-level tracking tests
       therefore judge the fine delay, not the code NCO's offset
   * - C/N0 readings of split channels at low C/N0
     - the estimate is unbiased on the mean of the linear ratio
       (``make dumplevel-cn0``: within 0.91 dB at 30 dB-Hz and 0.2 dB from
       35 dB-Hz up). A block that shows no signal reads 0, so at 30 dB-Hz
       with 128-dump blocks the mean of the readings in dB is 2.97 dB low.
       Gaining code lock takes a whole block of ``2^n`` dumps
   * - zero-event lock figures
     - the false-lock probability on noise and the lock-loss rate at
       45 dB-Hz (``make dumplevel-cn0``) are upper bounds from runs with no
       event
   * - combiner area
     - the detector pipeline carries 28 multipliers, three vectoring
       CORDICs and four dividers for every dump, and the C/N0 estimate adds
       about 11,400 cells (3,600 flops) and raises the combiner's state RAM
       from two to five macros of 128x64 bits
   * - secondary-code search figures rest on the codes
     - the figures of ``make sync-search`` use team-made codes drawn again
       until no other cyclic shift agrees with the code, or with its chip
       changes, in more than 60% of its chips. With plain random codes the
       search locks on the right phase within two windows in 986 (``K`` =
       25), 920 (``K`` = 20, signed), 766 (``K`` = 10 on magnitude) and 917
       (``K`` = 20 on magnitude) of 1,000 trials. The standard secondary
       codes are believed to meet the 60% bound, which was not checked
       against their tables, as none is in the repository
   * - short search windows on magnitude
     - with ``W`` = 16 the magnitude search has no margin for one sign
       error at ``K`` = 5, 6, 9 to 14 and 17 to 20, so short windows suit
       only some code lengths
   * - channel that can never align
     - a channel with ``sym.mode`` = 2, ``sym.sec_search`` = 1 and code 0
       shorter than two chips never aligns, and the commit is not refused
   * - two streams on one grid
     - the epoch move puts boundaries on stream 0's grid. Stream 1 forms
       symbols only when its data index reaches multiples of ``N1`` on that
       grid, which holds for the standard signals, whose data codes follow
       code 0 with the same offset; the commit check does not test it
   * - histogram after a secondary lock
     - in histogram mode the sets between a secondary lock and the lane's
       move of the index (one or two dumps) enter the histogram, wiped at
       the old index. The first histogram symbol after an epoch move
       includes the move's partial dump, and its first sample index is the
       move set's boundary
   * - histogram symbol during a pending move
     - a histogram-mode symbol that completes on a set meeting a pending
       move is reached by the model's unit test and by the unit testbench,
       whose moves land up to two dumps late, but by no top-level case,
       because the lane ends a move at the next set
   * - unit testbench references
     - the unit testbenches of the synchronization unit, its search engine
       and the combiner keep references of their own
       (``sync_ref.py``, ``search_ref.py``, ``combloop_ref.py``), written
       from the specification, beside the project's model, which the
       top-level tests compare. The search engine's rule for the smallest
       hypothesis on a tie is checked only through its internal decision,
       because a tied window never locks
   * - synchronization unit resets
     - the unit testbench resets the unit with an update in its pipeline
       before the offer, not while its records are being sent
   * - secondary-code relation limits
     - ``sec[j].offset`` holds 0 to 31 epochs, and the relation of a
       following code holds only when its length divides that of code 0
   * - secondary memory written during a search
     - a write to a running channel's secondary memory while its search runs
       gives an unspecified result
   * - test reach of the secondary-code follower rule
     - the lane unit tests ``lane_sync_follow`` and
       ``lane_with_code_sync_follow`` align a split channel whose codes 1
       and 2 follow code 0 at random offsets, and every other L1 lane case
       carries random follower fields that must have no effect. The
       top-level cases use shortened codes (at most 2^20 samples a
       stream), so the 100-chip E5 pilot secondary codes run only in the
       unit testbench
   * - full load with the loops closed
     - in ``top_full_load_closed`` only the first two boundary bursts of
       each band have every channel in one chunk, the later ones span two
       chunks; two of the 80 channels are compared with the model bit for
       bit, the others for order, a minimum prompt and a least count of
       symbol and event records. The searching channels use 511-chip codes
       with 0.25 ms epochs and windows of 16 dumps so that a lock fits in
       10 ms, and the symbol ring is read only at the end of the run
   * - notch adaptation speed depends on the input level
     - the notch filters use plain LMS without power normalization, so the
       convergence time scales with the square of the input level; the AGC
       holds that level, but ``notch_mu`` is set for the level the AGC
       target gives
   * - acquisition storage
     - the engine holds 21 macros of 256x256 bits and six smaller ones
       (``doc/arch/acq.rst``), more than the rings, scheduler and code
       generator together
   * - snapshot overrun at the top level
     - a snapshot that falls behind the ring and ends its search with
       ``LOST`` is tested only in the acquisition unit testbench
       (``acq_search_lost``). At the top level the snapshot port requests
       each ring word as soon as it is written and would have to fall 512
       words behind (256 on a sideband stream), at least 81,920 core
       cycles. Only a lane reading the same macro delays it, lanes are
       served round robin at one word in eight cycles each, and the closed
       full load leaves it at most one word behind (99.8% slack in
       ``top_full_load_closed``), so no specified traffic reaches it.
       ``LOST`` by a stream restart is tested at the top level
       (``top_acq_resets``)
   * - aiding during a coast
     - a coast starts from the averaged frequency integrator, and over a
       one-second outage the coasting channel's fine delay moves 0.011 chip
       with valid aiding and 0.031 chip without (``make
       dumplevel-outage``), most of the latter from the run's 2 Hz/s
       Doppler ramp; the average lags the integrator by about 63 dumps of
       change under a constant Doppler rate
   * - dump-level zero-mean check
     - the check that the mean code error lies within two standard errors
       of zero (``make dumplevel-bpsk``, ``make dumplevel-jitter``) would
       fail on about one seed in twenty for an unbiased loop; the runs use
       fixed seeds
   * - package constants read by the model
     - the model's package reader (``dv/model/packing.py``) evaluates every
       integer ``localparam`` of ``rb_pkg.sv`` as an expression, so those
       constants must be plain arithmetic, with no system function
   * - lane job span behind a job ahead
     - the span of a queued job starts when the job ahead in its lane has
       read its last ring word, so it leaves out the wait behind that job.
       The margin of one worst-case job from dispatch to the last ring read
       therefore holds only for a job dispatched to a lane that holds no
       other job
   * - formal progress bounds
     - the lane's completion bound on a full chunk is counted from two
       proofs, ``lane:bmc`` (a chunk cut to 16 groups, 120 cycles) and
       ``lane:step`` (the rest of each pass, by k-induction), and assumes
       that the cut run's pass boundaries are those of a full chunk,
       although its ring fetches two words a pass. The count gives 388
       cycles for one pass and 656 for a split job with servers that hold
       back two cycles at a time, so the 544-cycle worst-case job behind
       the dispatch margin is not proved. In simulation the lane job
       checker asserts it on every queued job of every top-level test, and
       ``top_full_load_job_bound`` holds every job to it, also one taken by
       an idle lane. The commit
       bound (``sched:commit``, 28 cycles at two lanes)
       is a bounded proof of depth 120 with lanes whose jobs last at least
       28 cycles. Commits take the context sequencer's lowest priority, so
       the bound holds only while lanes hold their jobs longer than it
       (``make formal``)
   * - selection tree proof size
     - levels 3 to 6 of the 80-channel tree are not proved at 80 channels.
       ``pick:top`` proves levels 0 to 2 there, which hold every node that
       mixes channels and padding, ``pick:prove`` proves the whole tree at
       16 channels, and the formal section of the verification document
       gives the argument for the rest (``make formal``)
   * - timing between units
     - ``make block-timing`` times the assembled layout build over the
       units' routed netlists and extracted parasitics, but the top level is
       not laid out. The nets between units carry only the port wires of
       each unit's own extraction, and the clock reaches every unit's clock
       pin with no delay of a top-level tree, so the 150 ps of setup
       uncertainty stands for both, and hold between units is timed with the
       units' own trees as they are. The full build is synthesized
       (``make synth``) but not laid out
   * - gate-level checks
     - the netlist has no unit modules, so no checker or probe is bound in
       ``make gate-test``, and the testbench's comparison with the model and
       its register reads alone decide. That the second lane took chunks of
       ``gate_two_lane`` is shown by three channels seen held by lanes at
       once through their status registers
   * - coverage reach
     - ``make coverage`` counts a ranked subset of the tests, and the one-lane
       top is its only top-level build, so code that only another size
       elaborates (generate branches of the full-size build) has no
       coverage points and is not in the figures. A test added after the
       list was ranked is printed as not yet ranked and is not counted until
       the list is written again
   * - reset check of the GF(64) engine
     - ``a_control_reset`` in ``rb_dec_gf_chk`` checks that every control
       register of ``rb_dec_gf`` itself holds its reset value after a cycle
       in reset, which kills mutant M134. The registers of the engine's
       sub-units (load, row, syndrome, check-node and convolution units) are
       not in it
   * - dump order check across a restart
     - ``a_dump_order`` in ``rb_host_chk`` forgets a channel's last dump
       record at a start, so it checks the order of dump records within one
       generation only
   * - depth of the DMA order proof
     - ``dma:bmc`` checks the record order of ``rb_host_dma`` to depth 27,
       and a record written after a dropped record of its channel is first
       reached at step 35 (``dma:cover``), because every beat is registered
       at the ring input. That case is covered but not proved. A run of
       ``dma:bmc`` at depth 36 had reached step 31 after 190 s of solver
       time, each step taking longer than the last, and was stopped, because
       the full depth would not fit the formal target's limit of 600 s a
       task
   * - mutant M086 waived
     - the row that resets the scheduler's ``read_valid_q`` to 1 survives
       every test and is not proved equal. Only a core reset of one cycle
       can show it, and the core reset synchronizer holds the reset for at
       least two cycles. The equivalence script for mutants cannot read a
       unit whose arrays are RAM macros, so no proof was made

Checks not yet run
------------------

``make pnr``, ``make block-timing``, ``make equivalence``, ``make synth``,
``make gate-synth``, ``make gate-test`` and ``make gate-xreset`` stay
outside CI, and their latest results, with the commit they ran on, are in
the layout and timing documents. ``top_two_lane`` was not run on the
netlist (``gate_two_lane`` was), and no decoder case runs at gate level,
because the decoder's cases force the symbol link on the top's hierarchy.
