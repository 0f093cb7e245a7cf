${AG_ROOT}/rtl/cbs/ag_cbs_solver_mul.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_delay.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_sqrt.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_terms.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_state.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_instants.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_carrier.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_offsets.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_window.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_average.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_hold.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_end.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_crossing.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver_result.sv
${AG_ROOT}/rtl/cbs/ag_cbs_solver.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_excess.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_load.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_trip.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_progress.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_zero.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_land.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_removal.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_solve.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_fsm.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq.sv
${AG_ROOT}/rtl/cbs/ag_cbs.sv
