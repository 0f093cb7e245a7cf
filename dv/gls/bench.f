// top: tb_top
--timescale 1ns/1ps
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
-f ${AG_ROOT}/rtl/common/macro_models.f
${AG_GLS_NETLIST}
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/empty.v
+incdir+${AG_ROOT}/dv/tb
${AG_ROOT}/dv/tb/ag_pin_checker.sv
${AG_GLS_DIR}/tb_top.sv
${AG_ROOT}/dv/gls/ag_x_check.sv
