[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The excess count is read first, on its own, and the second read takes it as
# a loaded module. Read in one piece the design calls the package's saturating
# adder at two widths, and read_slang stops on the clash of their names.
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv ag_cbs_seq_excess.sv --top ag_cbs_seq_excess
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv ag_regs_pkg.sv ag_regs_shadow.sv ag_cbs_seq_load.sv ag_cbs_seq_trip.sv ag_cbs_seq_progress.sv ag_newton_seed.sv ag_newton_recip.sv ag_tdet_divide.sv ag_cbs_seq_zero.sv ag_cbs_seq_land.sv ag_cbs_seq_removal.sv ag_cbs_seq_solve.sv ag_cbs_seq_fsm.sv ag_cbs_seq.sv ag_dpwm_override.sv ag_transient_formal.sv ag_transient_props.sv bind.sv --top ag_transient_formal
prep -top ag_transient_formal

[files]
../rtl/common/ag_pkg.sv
../rtl/common/ag_assert.svh
../rtl/regs/ag_regs_pkg.sv
../rtl/regs/ag_regs_shadow.sv
../rtl/cbs/ag_cbs_seq_load.sv
../rtl/cbs/ag_cbs_seq_excess.sv
../rtl/cbs/ag_cbs_seq_trip.sv
../rtl/cbs/ag_cbs_seq_progress.sv
../rtl/common/ag_newton_seed.sv
../rtl/common/ag_newton_recip.sv
../rtl/tdet/ag_tdet_divide.sv
../rtl/cbs/ag_cbs_seq_zero.sv
../rtl/cbs/ag_cbs_seq_land.sv
../rtl/cbs/ag_cbs_seq_removal.sv
../rtl/cbs/ag_cbs_seq_solve.sv
../rtl/cbs/ag_cbs_seq_fsm.sv
../rtl/cbs/ag_cbs_seq.sv
../rtl/dpwm/ag_dpwm_override.sv
ag_transient_formal.sv
ag_transient_props.sv

[file bind.sv]
bind ag_transient_formal ag_transient_props u_props (
    .*,
    .mode       (cfg_core.mode),
    .seq_state  (u_seq.u_fsm.state_q),
    .seq_elapsed(u_seq.u_fsm.elapsed_q),
    .seq_false  (u_seq.false_seen_q),
    .seq_dir_up (u_seq.u_fsm.dir_up_q),
    .hold_len   (u_override.hold_len_q),
    .last_len   (u_override.last_len_q)
);
