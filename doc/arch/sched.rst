Scheduler microarchitecture
---------------------------

rb_sched is built from five modules. ``rb_sched`` holds the per-channel flags,
the eligibility logic, the dispatch check, the late check and the status
port. ``rb_sched_pick`` is the comparison tree, ``rb_sched_key`` computes a
dispatch deadline key, ``rb_sched_ctx`` owns the context RAMs and the lane
ports, and ``rb_sched_ctl`` takes the host commands and runs the pending
commit and the pending start.

Storage
~~~~~~~

==================  ==========================  ===============================
Store               Full build (80 channels)    Layout build (8 channels)
==================  ==========================  ===============================
context RAM 0 to 2  3 x rb_ram_sp 256 x 256     3 x rb_ram_sp 64 x 256
                    (fakeram7_256x256)          (fakeram7_64x256)
loop RAM            rb_ram_sp 128 x 192         rb_ram_sp 16 x 192 (flops)
                    (3 x fakeram7_128x64)
channel flags       about 75 flops a channel    about 75 flops a channel
pending commit      one chan_cfg_t (512 flops)  same
pending start       one start_t less its chunk  same
job register        one job_t, shared by every  same
                    lane port
==================  ==========================  ===============================

The loop word (``nco_ctl_t``, 156 bits) is padded to 192 bits so that it
tiles three 128 x 64 macros. Words 7 and 8 of the context are left unused.

Pipelines
~~~~~~~~~

Eligibility takes two register stages. The chunk counts of the four streams
are registered first, then each channel compares its next chunk with the
counts of its one or two streams. The eligible vector and the keys enter the
tree, which registers every level, so its winner appears ceil(log2 channels)
+ 1 cycles after its inputs. Each node holds one 32-bit subtraction and a
two-way multiplexer.

The dispatch check takes one more register stage. It reads the winner's next
chunk and streams out of the channel arrays, then compares them with the live
flags and the registered chunk counts. A dispatch marks the channel busy,
advances its next chunk and starts a key computation (two stages, one 32-bit
addition each). Only one job is held between the dispatch and the transfer,
and a dispatch needs a lane with ``ready`` high, so no channel waits in the
scheduler for a lane.

The context sequencer runs one operation at a time, chosen in an idle cycle
by priority: writeback, job read, commit, start. A job read takes three
cycles (words 0, 3, 6 and the loop word, then words 1 and 4, then words 2
and 5), and the job is complete one cycle after the last read. A writeback or
a start writes words 2, 3 and 6, then 4, then 5. A commit writes words 0 and
1. A stale writeback takes one cycle and writes nothing. The writeback
payload is written straight from the lane's port, which holds it until
``ready``, so the scheduler keeps no copy.

Budgets
~~~~~~~

A job takes seven cycles from the dispatch decision to ``valid`` at the lane
when the sequencer is free, and a writeback four. At the worst-case load of
8 jobs per 256 cycles the sequencer is busy about 64 of every 256 cycles,
and a lane that asks for a job waits at most about 40 cycles behind the
writebacks of the other lanes. Because every lane holds one queued job while
it runs, this wait falls inside the running pass.

Commands are answered in one cycle (commit, stop) or three (start). A start
waits for its channel to drain, which can take a running and a queued job
and one update, up to about 9,300 cycles. A second start waits behind it, while commits and stops
of other channels go ahead.

Timing notes
~~~~~~~~~~~~

The start window check and the late check compare 42-bit sample counts. Each
comparison has a register stage of its own, with the 42-bit limit formed in
the stage before, so no stage holds more than one carry chain. The dispatch
stage reads the winner's 32-bit next chunk through a 7-level multiplexer
into a register, so the decision cycle holds one 32-bit comparison and the
one-bit flag multiplexers.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/sched``) runs lane models that take jobs and
write back after random delays, a loop model that answers every dump and
initialization after a random delay (sometimes before the writeback that
reports the boundary), a ring model, and a host model. A reference model
written from the interface section checks every job (owner, chunk order,
generation, configuration, loop word, dynamic state, IF rates, chunk
completeness, lateness) and every command answer, and at the end of each run
that every complete chunk of every active channel was processed exactly once.
The tests are listed in ``dv/unit/sched/tests.yaml`` and all pass in the
simulator, in the full and the layout build, with four-state values and with
a random two-state start of the scheduler.
