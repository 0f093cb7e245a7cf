// top: tb_prot
// dut: ag_prot
--timescale 1ns/1ps
-f ${AG_ROOT}/rtl/prot/prot.f
${AG_ROOT}/dv/unit/prot/tb_prot.sv
