// top: tb_pest
// dut: ag_pest
--timescale 1ns/1ps
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
-f ${AG_ROOT}/rtl/pest/pest.f
${AG_ROOT}/dv/unit/pest/tb_pest.sv
