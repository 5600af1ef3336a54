-Isw/include
-Idv/model
-CFLAGS -I${PWD}/sw/include
-CFLAGS -I${PWD}/dv/model
rtl/pkg/alb_pkg.sv
rtl/est/alb_est_counters.sv
rtl/est/alb_est_mul.sv
rtl/est/alb_est_mac.sv
rtl/est/alb_est_trim.sv
rtl/est/alb_est_box.sv
rtl/est/alb_est_recip.sv
rtl/est/alb_est_busy_div.sv
rtl/est/alb_est_pred_act.sv
rtl/est/alb_est_pred.sv
rtl/est/alb_est.sv
dv/units/est/est_ref.cpp
dv/model/alb_model.cpp
dv/model/alb_model_hint.cpp
dv/model/alb_model_trim.cpp
dv/model/alb_model_pred.cpp
dv/model/alb_model_auth.cpp
dv/model/alb_model_visit.cpp
dv/units/est/est_dpi.cpp
dv/units/est/tb_est.sv
