-F pkg/pkg.f
-F if/if.f
-F lib/lib.f
-F intake/intake.f
-F ring/ring.f
-F sched/sched.f
-F code/code.f
-F lane/lane.f
-F comb/comb.f
-F loop/loop.f
-F sync/sync.f
-F acq/acq.f
-F meas/meas.f
-F dec/dec.f
-F host/host.f
-F top/top.f
