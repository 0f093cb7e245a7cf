// top: tb_dpwm
// dut: ag_dpwm
--timescale 1ns/10ps
+incdir+${AG_ROOT}/rtl/common
+incdir+${AG_ROOT}/dv/unit/dpwm
${AG_ROOT}/rtl/common/ag_pkg.sv
-f ${AG_ROOT}/rtl/dpwm/dpwm.f
${AG_ROOT}/dv/unit/dpwm/tb_guard_model.sv
${AG_ROOT}/dv/unit/dpwm/tb_dpwm_model.sv
${AG_ROOT}/dv/unit/dpwm/tb_dpwm.sv
