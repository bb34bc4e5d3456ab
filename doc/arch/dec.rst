Decoder microarchitecture
-------------------------

``rb_dec`` is built from six sub-units and the code memory. The register
file ``rb_dec_regs`` holds the formats, code slots and stream settings in
flops and checks stream commits. The front ``rb_dec_front`` takes the symbol
link, scales and stores the symbols, aligns the streams and queues complete
frames and windows. The job path ``rb_dec_job`` takes one job at a time,
copies its symbols through the deinterleaving address generator into the job
buffer, starts an engine for each codeword and builds the records. The
Viterbi engine ``rb_dec_vit``, the binary LDPC engine ``rb_dec_ldpc`` and
the GF(64) LDPC engine ``rb_dec_gf`` (see `GF(64) LDPC engine
microarchitecture`_) run one at a time and read the job buffer.

The code memory ``rb_dec_ldpc_code`` is placed in ``rb_dec`` beside the
engines. Its host port serves the register file, and its engine port serves
both LDPC engines. Because only one engine runs at a time, ``rb_dec`` ORs the
two engines' ``code_want`` and ``code_read`` and takes the word address of
the engine that reads. The read data and ``code_stall`` go to both engines,
and the idle one ignores them.

.. list-table::
   :header-rows: 1

   * - Storage
     - Full build
     - Layout build
   * - symbol memory
     - 2,048 x 256 (eight 256 x 256 macros)
     - 256 x 256 (one macro)
   * - front state, per stream
     - 128 x 192 (three 128 x 64 macros)
     - flops
   * - job queue fields
     - 128 x 64 (one 128 x 64 macro)
     - flops
   * - job buffer
     - 256 x 32 (one macro)
     - the same
   * - saved path metrics, per stream
     - 128 x 512 (four 64 x 256 macros)
     - 64 x 512 (two 64 x 256 macros)
   * - Viterbi survivors
     - 512 x 64 (four 256 x 32 macros)
     - the same
   * - code memory, shared by the LDPC engines
     - 4,096 x 39 (two 2,048 x 39 macros)
     - the same
   * - binary LDPC messages and posteriors
     - one 2,048 x 39 macro each
     - the same
   * - GF(64) posteriors
     - 256 x 512 (two 256 x 256 macros)
     - the same
   * - GF(64) messages
     - 512 x 512 (four 256 x 256 macros)
     - the same

The front and the job path meet at the job handoff. The front offers the
job at the queue's head while no flush, commit or symbol write is pending,
and may withdraw the offer for a cycle, because a symbol write can overwrite
the offered job. A job that stays offered stays the same. While the job is
in its copy the front aborts it when the stream is flushed or a symbol lands
on the frame's first address, and the job path then writes nothing for it.
Once the copy ends the front releases the frame's protection, and the job is
decoded and written whatever happens to its stream afterwards. The job also
carries whether it is the first of its stream to end its copy since the
stream's last flush, and a continuous window marked so starts afresh, also
when the windows before it were dropped.

The link may bring three items in consecutive cycles (a flush and both
streams' symbols of one update), which the front's four-item link buffer
takes. A symbol is stored by a read and a write of its 256-bit word, so the
front cannot store a symbol in every cycle for long. The synchronization
unit sends at most one update in 20 cycles, so the buffer never fills from
it, but a link that brings an item in every cycle overflows it.
