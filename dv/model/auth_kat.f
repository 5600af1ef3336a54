-Idv/model
dv/model/tb_auth_kat.sv
dv/model/alb_model_auth.cpp
dv/model/alb_model_auth_kat.cpp
