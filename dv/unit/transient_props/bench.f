// top: tb_transient_props
--timescale 1ns/1ps
-f ${AG_ROOT}/rtl/common/common.f
-f ${AG_ROOT}/rtl/common/macro_models.f
${AG_ROOT}/rtl/regs/ag_regs_pkg.sv
${AG_ROOT}/rtl/regs/ag_regs_apb.sv
${AG_ROOT}/rtl/regs/ag_regs_shadow.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_excess.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_load.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_trip.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_progress.sv
${AG_ROOT}/rtl/tdet/ag_tdet_divide.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_zero.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_land.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_removal.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_solve.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq_fsm.sv
${AG_ROOT}/rtl/cbs/ag_cbs_seq.sv
${AG_ROOT}/rtl/dpwm/ag_dpwm_override.sv
${AG_ROOT}/rtl/evcap/ag_evcap_log.sv
${AG_ROOT}/rtl/evcap/ag_evcap_cap.sv
${AG_ROOT}/formal/ag_transient_formal.sv
${AG_ROOT}/formal/ag_capture_formal.sv
${AG_ROOT}/formal/ag_transient_props.sv
${AG_ROOT}/formal/ag_evcap_log_props.sv
${AG_ROOT}/formal/ag_capture_props.sv
${AG_ROOT}/dv/unit/transient_props/tb_transient_props.sv
