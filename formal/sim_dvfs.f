-f dv/units/dvfs/files.f
-f formal/dvfs/sim.f
