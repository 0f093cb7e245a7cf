${AG_ROOT}/rtl/dpwm/ag_dpwm_carrier.sv
${AG_ROOT}/rtl/dpwm/ag_dpwm_modulator.sv
${AG_ROOT}/rtl/dpwm/ag_dpwm_dead_comp.sv
${AG_ROOT}/rtl/dpwm/ag_dpwm_override.sv
${AG_ROOT}/rtl/dpwm/ag_dpwm_hold_loop.sv
${AG_ROOT}/rtl/dpwm/ag_dpwm_hold_ff.sv
${AG_ROOT}/rtl/dpwm/ag_gate_guard.sv
${AG_ROOT}/rtl/dpwm/ag_dpwm.sv
