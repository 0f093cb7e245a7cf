+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/common/ag_sync.sv
${AG_ROOT}/rtl/common/ag_reset_sync.sv
${AG_ROOT}/rtl/common/ag_newton_seed.sv
${AG_ROOT}/rtl/common/ag_newton_recip.sv
${AG_ROOT}/rtl/common/ag_newton_sqrt.sv
${AG_ROOT}/rtl/common/ag_plant_terms.sv
${AG_ROOT}/rtl/common/ag_ram_sp.sv
-f ${AG_ROOT}/rtl/common/macro_models.f
${AG_ROOT}/rtl/regs/ag_regs_pkg.sv
${AG_ROOT}/rtl/regs/ag_regs_apb.sv
${AG_ROOT}/rtl/regs/ag_regs_shadow.sv
${AG_ROOT}/rtl/regs/ag_regs_evcap.sv
${AG_ROOT}/rtl/regs/ag_regs.sv
${AG_ROOT}/rtl/sense/ag_sense_queue.sv
${AG_ROOT}/rtl/sense/ag_sense_hampel.sv
${AG_ROOT}/rtl/sense/ag_sense_chan.sv
${AG_ROOT}/rtl/sense/ag_sense_isum.sv
${AG_ROOT}/rtl/sense/ag_sense_fe.sv
${AG_ROOT}/rtl/seq/ag_ref_seq.sv
${AG_ROOT}/rtl/comp/ag_comp.sv
${AG_ROOT}/rtl/pm/ag_pm_recip.sv
${AG_ROOT}/rtl/pm/ag_pm_cycle_avg.sv
${AG_ROOT}/rtl/pm/ag_pm_balance.sv
${AG_ROOT}/rtl/pm/ag_pm_handover.sv
${AG_ROOT}/rtl/pm/ag_pm_set.sv
${AG_ROOT}/rtl/pm/ag_phase_mgr.sv
-f ${AG_ROOT}/rtl/dpwm/dpwm.f
${AG_ROOT}/rtl/prot/ag_prot.sv
-f ${AG_ROOT}/rtl/tdet/tdet.f
-f ${AG_ROOT}/rtl/cbs/cbs.f
-f ${AG_ROOT}/rtl/pest/pest.f
-f ${AG_ROOT}/rtl/evcap/evcap.f
${AG_ROOT}/rtl/top/ag_top.sv
