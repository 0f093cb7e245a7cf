// top: tb_pm
// dut: ag_phase_mgr
-f ${AG_ROOT}/rtl/pm/pm.f
${AG_ROOT}/dv/unit/pm/tb_pm.sv
