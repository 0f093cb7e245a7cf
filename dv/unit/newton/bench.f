// top: tb_newton
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_newton_seed.sv
${AG_ROOT}/rtl/common/ag_newton_recip.sv
${AG_ROOT}/rtl/common/ag_newton_sqrt.sv
${AG_ROOT}/dv/unit/newton/tb_newton.sv
