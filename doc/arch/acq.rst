Acquisition engine microarchitecture
------------------------------------

``rb_acq`` runs one search at a time in three phases: snapshot capture
(``rb_acq_snap``), code load (``rb_acq_code``) and search. During the search a
frame sequencer (``rb_acq_feed``) feeds one streaming transform
(``rb_acq_fft``) with one complex sample every cycle, and the spectrum side
(``rb_acq_spectrum``, ``rb_acq_peaks``) consumes its output in the same
cycle. ``rb_acq_regs`` holds the registers and the start checks.

Transform
~~~~~~~~~

``rb_acq_fft`` is a radix-2 single-path delay-feedback pipeline of 13 stages
(``rb_acq_fft_stage``). Stage ``s`` has a delay line of ``4096 >> s`` samples
and a butterfly whose sum, rounding and saturation form one register stage.
The difference path feeds the delay line from that stage, so the feedback
loop is one cycle long. Four registers follow the butterfly: twiddle table,
four 16 x 16 products, two sums, and rounding with saturation. The stage
latency is its span plus five, and the transform latency is 8,257 advances.

Every register of the transform is enabled by ``advance``, so the input can
stall at any sample. Each stage counts its own frame position from a reset
value equal to minus its latency, so no position travels with the data. A
tag (live, frame kind, direction, scale mask) travels with every sample. The
differences of a block leave a stage during the first half of the next
block, possibly of the next frame, so each stage keeps the tag of the block
whose differences it holds.

Delay lines of 128 samples or less are shift registers. Longer ones are
single-port macros with words of several samples, written once and read once
per word time in different cycles:

=====  =======  ===============  ==========================
Stage  Span     Word             Macros
=====  =======  ===============  ==========================
0      4,096    8 samples        2 x 256x256
1      2,048    8 samples        1 x 256x256
2      1,024    8 samples        2 x 64x256
3      512      8 samples        1 x 64x256
4      256      2 samples        1 x 128x64
5-12   128-1    flops            8,160 flops
=====  =======  ===============  ==========================

The twiddle table is the generated ``rb_acq_twiddle_rom`` (2,049 quarter-wave
entries, generator ``rb_acq_twiddle_rom.py`` beside it). Each stage reads it
twice, at indices whose low ``s`` bits are zero, so synthesis keeps only the
entries a stage can reach.

Search
~~~~~~

The sequencer runs whole frames of 8,192 samples back to back. For each
hypothesis, bin, window and block it sends, for every segment ``j``, the
signal frame and then the replica frame, then two idle frames, then the
inverse frame. The two idle frames cover the transform latency (8,257
advances is more than one frame), so the last replica product has been
summed before the inverse frame reads the sums. A search ends with two idle
frames that push the last inverse frame out. The next frame's loops, first
sample index and bin phase are decided 32 samples before the frame ends; the
phase ``f_b * i0`` is formed by three 16 x 16 products in three stages.

The feed pipeline has four stages: memory read (snapshot word, code word or
sum word), sample selection with the trigonometric table, mixing products,
and mixing sums. The code phase of the replica is one 32-bit accumulator per
sample; the chip index update uses its carry and a precomputed increment.

The spectrum side keeps three memories, all single-port with 256-bit words:

* the signal spectrum of the current segment (1,024 words, 8 bins each),
  written by the signal frame and read by the next replica frame;
* the coherent sum (1,024 words), read and rewritten once per 8 products and
  read one word per cycle, in bin order, by the inverse frame;
* the non-coherent powers (two banks of 256 words, 8 lags each, split by word
  parity), so the next word is read while the last one is written.

Products take four stages (products, sums, rounding bias, shift with
saturation). The cell power is summed with the stored power in the cycle it
is offered to the peak list, which compares it with all four peaks in one
stage and inserts it in the next. Offers come at most every second cycle.

Timing
~~~~~~

The transform, the sequencer, the spectrum side and the peak list were each
synthesized alone at the slow corner with every port given 30% of the core
cycle. Each meets 2,444 ps by the synthesis estimate; the longest paths are
the twiddle products, the next-bin frequency add, and the power sum with its
saturation ahead of the peak offer. The transform alone has 72,240 cells, of
which 16,191 are registers. The full build with the engine, synthesized by
the ``make synth`` recipe, meets the clock with 7 ps to spare by the
estimate, and its worst path lies in a lane. It has 1,031,088 cells, 252,855
registers and 49 macros of 256x256, of which the engine holds 21.

Storage
~~~~~~~

=====================  ===================================  =========
Store                  Macros                               Bits
=====================  ===================================  =========
snapshot samples       8 x 256x256                          524,288
code chips             2 x 256x32                           16,384
transform delay lines  3 x 256x256, 3 x 64x256, 1 x 128x64  253,952
signal spectrum        4 x 256x256                          262,144
coherent sum           4 x 256x256                          262,144
non-coherent powers    2 x 256x256                          131,072
=====================  ===================================  =========

That is 21 macros of 256x256, 3 of 64x256, 1 of 128x64 and 2 of 256x32. The
transform has 16,191 registers in synthesis (8,160 of them in the short
delay lines), the spectrum side 1,650, the sequencer 668 and the peak list
325; the snapshot capture, code load and registers add about 1,500 by count
of their declarations. The engine has its own memories
and reads the ring and the code generator only through their
lowest-priority ports, so it costs the lanes no ring or chip access.

Search time
~~~~~~~~~~~

With ``J`` segments and ``W`` windows, the search phase takes
``8192 * ((2J + 3) * H * NB * W * Q + 2)`` cycles, plus the code load, plus
the snapshot, which runs at the stream's own rate. The unit tests measure
the whole search from START to the record with the ring words arriving every
40 cycles:

=================================  ==========================================  ===========
Test                               Search                                      Core cycles
=================================  ==========================================  ===========
``acq_search_l1_small``            M 4,092, 1 window, 1 segment, 3 bins        241,988
``acq_search_ca_period_end``       M 8,184, 2 windows, 2 segments, Q 2         399,616
``acq_search_secondary``           M 8,184, K 2, H 2, 2 windows, 4 segments    530,638
``acq_search_e5_window``           M 13,640, 4 windows, 4 segments             603,428
=================================  ==========================================  ===========

By the formula, a C/A search of 41 bins with ``M`` = 8,184, ``K`` = ``Q`` =
``H`` = 1 takes 4.72 million cycles (11.5 ms) after its snapshot.
