[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv ag_prot.sv ag_prot_props.sv bind.sv --top ag_prot
prep -top ag_prot

[files]
../rtl/common/ag_pkg.sv
../rtl/common/ag_assert.svh
../rtl/prot/ag_prot.sv
ag_prot_props.sv

[file bind.sv]
bind ag_prot ag_prot_props u_props (
    .*,
    .escalation_run(run_q),
    .hiccup_timer  (timer_q),
    .ov_first      (ov_first_q),
    .uv_first      (uv_first_q)
);
