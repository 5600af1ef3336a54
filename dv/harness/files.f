-f rtl/alb_pcu_sim.f
dv/harness/alb_quad.sv
dv/harness/main.cpp
dv/harness/lane.cpp
dv/harness/spec.cpp
dv/harness/estimator.cpp
dv/harness/droop_model.cpp
dv/harness/regulator.cpp
dv/harness/fll.cpp
dv/harness/thermal.cpp
dv/harness/margin.cpp
dv/harness/activity.cpp
dv/harness/reference.cpp
dv/harness/lease.cpp
dv/model/alb_model.cpp
dv/model/alb_model_hint.cpp
dv/model/alb_model_trim.cpp
dv/model/alb_model_visit.cpp
dv/model/alb_model_pred.cpp
dv/model/alb_model_auth.cpp
-CFLAGS -I${PWD}/sw/include
-CFLAGS -O2
