-f dv/tb/files.f
-f formal/sched/sim.f
-f formal/droop/sim.f
-f formal/arb/sim.f
-f formal/dvfs/sim.f
-f formal/evlog/sim.f
-f formal/visit/sim.f
-f formal/patch/sim.f
