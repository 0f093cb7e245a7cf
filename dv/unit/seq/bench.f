// top: tb_seq
// dut: ag_ref_seq
--timescale 1ns/1ps
-f ${AG_ROOT}/rtl/seq/seq.f
${AG_ROOT}/dv/unit/seq/tb_seq.sv
