// top: tb_apb
// dut: ag_top
-f ${AG_ROOT}/rtl/ag_top.f
+incdir+${AG_ROOT}/dv/tests/apb
${AG_ROOT}/dv/tests/apb/tb_apb.sv
