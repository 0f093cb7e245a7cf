// top: tb_props
--timescale 1ns/1ps
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
-f ${AG_ROOT}/rtl/dpwm/dpwm.f
-f ${AG_ROOT}/rtl/prot/prot.f
${AG_ROOT}/formal/ag_gate_guard_props.sv
${AG_ROOT}/formal/ag_dpwm_props.sv
${AG_ROOT}/formal/ag_prot_props.sv
${AG_ROOT}/dv/unit/props/tb_props.sv
