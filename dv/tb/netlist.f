-Isw/include
-Idv/model
-Idv/tb
-CFLAGS -I${PWD}/sw/include
-CFLAGS -I${PWD}/dv/model
rtl/pkg/alb_pkg.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
build/synth/alb_pcu.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
dv/tb/alb_tb_plants.sv
dv/tb/tb_top.sv
dv/tb/tb_reset_x.sv
dv/model/alb_model.cpp
dv/model/alb_model_hint.cpp
dv/model/alb_model_trim.cpp
dv/model/alb_model_visit.cpp
dv/model/alb_model_pred.cpp
dv/model/alb_model_auth.cpp
dv/model/alb_model_dpi.cpp
dv/tb/tb_auth_dpi.cpp
