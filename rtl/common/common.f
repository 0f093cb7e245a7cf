+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/common/ag_sync.sv
${AG_ROOT}/rtl/common/ag_reset_sync.sv
${AG_ROOT}/rtl/common/ag_newton_seed.sv
${AG_ROOT}/rtl/common/ag_newton_recip.sv
${AG_ROOT}/rtl/common/ag_newton_sqrt.sv
${AG_ROOT}/rtl/common/ag_plant_terms.sv
${AG_ROOT}/rtl/common/ag_ram_sp.sv
