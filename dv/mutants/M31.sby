[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Every register of both copies is compared, so the proof closes by induction
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv gold.sv evcap_log_contract.sv bind.sv --top ag_evcap_log
hierarchy -top ag_evcap_log
proc
flatten
rename ag_evcap_log gold
design -stash gold_design
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv gate.sv evcap_log_contract.sv bind.sv --top ag_evcap_log
hierarchy -top ag_evcap_log
proc
flatten
rename ag_evcap_log gate
design -copy-from gold_design gold
expose -dff gold gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
ag_pkg.sv {root}/rtl/common/ag_pkg.sv
ag_assert.svh {root}/rtl/common/ag_assert.svh
gold.sv {root}/rtl/evcap/ag_evcap_log.sv
gate.sv {gate}
evcap_log_contract.sv {root}/dv/mutants/evcap_log_contract.sv

[file bind.sv]
bind ag_evcap_log evcap_log_contract u_contract (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .trip_i      (trip_i),
    .event_open_i(event_open_i),
    .evt_valid   (evt_i.valid),
    .aligned_ok  (aligned.ok)
);
