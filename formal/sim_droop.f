-f dv/units/droop/files.f
-f formal/droop/sim.f
