// top: tb_top
// dut: ag_top
--timescale 1ns/1ps
-f ${AG_ROOT}/rtl/ag_top.f
+incdir+${AG_ROOT}/dv/tb
${AG_ROOT}/dv/tb/ag_pin_checker.sv
${AG_ROOT}/dv/tb/tb_top.sv
${AG_ROOT}/dv/tb/ag_comp_check.sv
${AG_ROOT}/dv/tb/ag_ontime_check.sv
${AG_ROOT}/dv/tb/ag_coverage.sv
