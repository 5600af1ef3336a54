-Isw/include
-Idv/model
-Idv/tb
+define+TB_RTL_DEPOSIT
-CFLAGS -I${PWD}/sw/include
-CFLAGS -I${PWD}/dv/model
-f rtl/alb_pcu_sim.f
dv/tb/alb_tb_plants.sv
dv/tb/tb_top.sv
dv/model/alb_model.cpp
dv/model/alb_model_hint.cpp
dv/model/alb_model_trim.cpp
dv/model/alb_model_visit.cpp
dv/model/alb_model_pred.cpp
dv/model/alb_model_auth.cpp
dv/model/alb_model_dpi.cpp
dv/tb/tb_auth_dpi.cpp
