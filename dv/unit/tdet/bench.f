// top: tb_tdet
// dut: ag_tdet
--timescale 1ns/1ps
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/common/ag_newton_seed.sv
${AG_ROOT}/rtl/common/ag_newton_recip.sv
${AG_ROOT}/rtl/common/ag_newton_sqrt.sv
${AG_ROOT}/rtl/common/ag_plant_terms.sv
-f ${AG_ROOT}/rtl/sense/sense.f
-f ${AG_ROOT}/rtl/tdet/tdet.f
${AG_ROOT}/dv/unit/tdet/tb_tdet.sv
