// top: tb_plant_terms
// dut: ag_plant_terms
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/common/ag_newton_seed.sv
${AG_ROOT}/rtl/common/ag_newton_recip.sv
${AG_ROOT}/rtl/common/ag_plant_terms.sv
${AG_ROOT}/dv/unit/plant_terms/tb_plant_terms.sv
