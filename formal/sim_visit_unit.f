-f dv/units/visit/files.f
-f formal/visit/sim.f
