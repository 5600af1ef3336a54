-Isw/include
-Idv/model
dv/tb/tb_model_selftest.sv
dv/model/alb_model.cpp
dv/model/alb_model_hint.cpp
dv/model/alb_model_trim.cpp
dv/model/alb_model_visit.cpp
dv/model/alb_model_pred.cpp
dv/model/alb_model_auth.cpp
dv/model/alb_model_dpi.cpp
-CFLAGS -I${PWD}/sw/include
