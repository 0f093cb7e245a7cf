[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv ag_gate_guard.sv ag_gate_guard_props.sv bind.sv --top ag_gate_guard
prep -top ag_gate_guard

[files]
../rtl/common/ag_pkg.sv
../rtl/common/ag_assert.svh
../rtl/dpwm/ag_gate_guard.sv
ag_gate_guard_props.sv

[file bind.sv]
bind ag_gate_guard ag_gate_guard_props u_props (
    .*,
    .timer_high_on (high_on_q),
    .timer_high_off(high_off_q),
    .timer_low_off (low_off_q)
);
