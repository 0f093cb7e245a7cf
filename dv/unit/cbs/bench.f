// top: tb_cbs
// dut: ag_cbs_solver
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/common/ag_newton_seed.sv
${AG_ROOT}/rtl/common/ag_newton_recip.sv
${AG_ROOT}/rtl/common/ag_newton_sqrt.sv
${AG_ROOT}/rtl/common/ag_plant_terms.sv
-f ${AG_ROOT}/rtl/cbs/cbs.f
${AG_ROOT}/dv/unit/cbs/tb_cbs.sv
