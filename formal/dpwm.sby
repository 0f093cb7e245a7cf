[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv ag_dpwm_carrier.sv ag_dpwm_modulator.sv ag_dpwm_dead_comp.sv ag_dpwm_override.sv ag_dpwm_hold_loop.sv ag_dpwm_hold_ff.sv ag_gate_guard.sv ag_dpwm.sv ag_gate_guard_props.sv ag_dpwm_props.sv bind.sv --top ag_dpwm
prep -top ag_dpwm

[files]
../rtl/common/ag_pkg.sv
../rtl/common/ag_assert.svh
../rtl/dpwm/ag_dpwm_carrier.sv
../rtl/dpwm/ag_dpwm_modulator.sv
../rtl/dpwm/ag_dpwm_dead_comp.sv
../rtl/dpwm/ag_dpwm_override.sv
../rtl/dpwm/ag_dpwm_hold_loop.sv
../rtl/dpwm/ag_dpwm_hold_ff.sv
../rtl/dpwm/ag_gate_guard.sv
../rtl/dpwm/ag_dpwm.sv
ag_gate_guard_props.sv
ag_dpwm_props.sv

[file bind.sv]
bind ag_dpwm ag_dpwm_props u_props (.*);
