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
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv ag_evcap_log.sv ag_evcap_log_props.sv bind.sv --top ag_evcap_log
prep -top ag_evcap_log

[files]
../rtl/common/ag_pkg.sv
../rtl/common/ag_assert.svh
../rtl/evcap/ag_evcap_log.sv
ag_evcap_log_props.sv

[file bind.sv]
bind ag_evcap_log ag_evcap_log_props u_props (
    .*,
    .entries(entries_q),
    .wr_ptr (wr_ptr_q)
);
