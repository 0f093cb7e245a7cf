+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/pm/ag_pm_recip.sv
${AG_ROOT}/rtl/pm/ag_pm_cycle_avg.sv
${AG_ROOT}/rtl/pm/ag_pm_balance.sv
${AG_ROOT}/rtl/pm/ag_pm_handover.sv
${AG_ROOT}/rtl/pm/ag_pm_set.sv
${AG_ROOT}/rtl/pm/ag_phase_mgr.sv
