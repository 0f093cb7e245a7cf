${AG_ROOT}/rtl/regs/ag_regs_pkg.sv
${AG_ROOT}/rtl/regs/ag_regs_apb.sv
${AG_ROOT}/rtl/regs/ag_regs_shadow.sv
${AG_ROOT}/rtl/regs/ag_regs_evcap.sv
${AG_ROOT}/rtl/regs/ag_regs.sv
