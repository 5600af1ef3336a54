-Idv/model
-CFLAGS -I${PWD}/dv/model
rtl/pkg/alb_pkg.sv
rtl/auth/alb_auth_sha.sv
rtl/auth/alb_auth.sv
dv/model/alb_model_auth.cpp
dv/units/auth/auth_dpi.cpp
dv/units/auth/tb_auth.sv
