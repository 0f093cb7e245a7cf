// top: tb_comp
// dut: ag_comp
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/comp/ag_comp.sv
${AG_ROOT}/dv/unit/comp/tb_comp.sv
