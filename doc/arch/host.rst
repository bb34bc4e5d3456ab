Host unit microarchitecture
---------------------------

rb_host is split into a register side (rb_host_regs with rb_host_axil,
rb_host_global, rb_host_cmd, rb_host_shadow, rb_host_stage and
rb_host_cfg_check) and a DMA side
(rb_host_dma with one rb_host_ring per record input). The two sides meet
only through the ring configuration and status signals. rb_host_axil holds
the AXI4-Lite address and data registers and picks the next access.
rb_host_global holds the global and ring registers and their read data, and
answers a write a cycle after performing it. rb_host_cmd keeps the last
command and its answer, each channel's error code and STATUS word, the
refusal count and the interrupt bits. rb_host_shadow holds the shadow RAM
and clears it after reset, and rb_host_stage the staging register of the
memory windows.

Register side
~~~~~~~~~~~~~

The AXI4-Lite slave has one holding register each for AW, W and AR, and a
sequencer that performs one access at a time. An access passes through a
decode stage, which classifies the address and registers the channel, the
window target and the word address, and an execute stage, which serves
global and ring registers directly. Accesses that need a partner or the
shadow RAM continue through wait states:

===================  ========================================================
Access               Steps after execute
===================  ========================================================
CFGk write           status lookup, RAM read, capture, merged write
CFGk or STARTk read  RAM read, capture
START param write    RAM read, capture, merged write
STATUS, NEXT_CHUNK   status lookup
COMMIT               wait for no command outstanding, two row reads, three
                     cycles of checks, request to the scheduler
START                wait, two row reads, request
STOP                 wait, request
window word 7        send the staged word to the code unit
unit range           request on the unit's register bus, wait for its answer
===================  ========================================================

The register interface has no throughput target, so the sequencer is not
pipelined.

The shadow and start parameters share one rb_ram_sp of 256-bit rows, four
rows per channel (rows 4c and 4c+1 the configuration, rows 4c+2 and 4c+3 the
start parameters). Its depth is the next power of two of four times the
channel count, at least 64 rows, so the full build (80 channels) uses
512 x 256 (two 256x256 macros) and the layout build (8 channels) one
64x256 macro. The RAM is cleared row by row after reset. The macros have no
write mask, so a 32-bit write is a read, a capture into a row register, and
a write of the merged row, with the RAM output registered before the merge.

The configuration checks run in two registered stages on the captured
512-bit configuration. The first stage makes each comparison (at most a
13-bit add and compare), and the second picks the lowest failing code.

The command state (outstanding flag, operation, channel, last error) and the
per-channel last error are flops. The staging register holds eight 32-bit
words, the target and the 12-bit word address.

DMA side
~~~~~~~~

Each ring writer has three parts:

* Admission and storage. The beat FIFO is two rb_ram_sp banks of
  FIFO_BEATS/2 x 128 bits, even beats in one bank and odd beats in the
  other. An input beat is registered at the ring's input, so the admission
  logic starts from a flop rather than from another unit's output, and it
  is written in the next cycle, because producers never wait. A write
  therefore always wins its bank and the read side retries the next cycle. Sequential reads and writes then settle into opposite banks,
  and both run at one beat a cycle. A small flop FIFO of FIFO_BEATS/4
  entries holds the length of each whole record.
* Burst builder. It pops one record length a cycle into a pending burst
  while the burst stays within 16 beats, the 4 KB page and the ring's free
  space. The free space is computed in two registered steps (the distance
  from the issue pointer to the read index, then the mask and the one-beat
  reserve), so the builder waits four cycles after each burst before it uses
  the space again. A stopped or disabled ring drops records by moving the
  FIFO read pointer past them once no issued beat of the ring is still
  unread.
* Response tracking. A flop queue of OUTSTANDING entries keeps the record
  and beat count of each issued burst. Responses pop it in order and either
  advance the write index and the delivered count or count the records as
  dropped. The drop counter adds the admission, builder and response drops
  of one cycle in a narrow adder, then adds that sum to the 32-bit count in
  the next stage.

rb_host_dma arbitrates round robin among the rings with a burst ready and
loads one AW register, which frees only when the address is taken, so at
most one burst waits on AW. Each grant also pushes a job (ring and beat
count) into an eight-entry queue. A reader takes jobs in order and reads
their beats into a four-entry prefetch FIFO that drives the W channel, so W
beats follow AW order and may run ahead of the address. The AW ID is the
ring number, and B responses are routed by ID, so the responses of one ring
are in order while rings may complete in any order.

Budgets
~~~~~~~

=============================  ==============================================
Item                           Full build
=============================  ==============================================
record FIFO per ring           256 beats in four 128x64 macros
record length FIFO per ring    64 x 5 bits of flops
outstanding bursts per ring    4
shadow RAM                     512 x 256 in two 256x256 macros
longest logic step             one 32-bit add or compare per stage (counters,
                               write index, free space)
DMA write bandwidth            one beat a cycle, 6.5 GB/s at 409.2 MHz
=============================  ==============================================

Both builds connect all four record inputs.

The four AXI valid outputs leave the unit through an AND with the core reset
pin, ahead of its synchronizer. The registers behind them still reset
synchronously, and because they stay in reset for two or three cycles after
the pin rises, the gate only ever forces a valid low and never releases one
asynchronously. The pin's path to these outputs is an asynchronous reset
path and is not timed as data.
