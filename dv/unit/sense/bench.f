// top: tb_sense
// dut: ag_sense_fe
--timescale 1ns/1ps
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/sense/ag_sense_chan.sv
${AG_ROOT}/rtl/sense/ag_sense_hampel.sv
${AG_ROOT}/rtl/sense/ag_sense_queue.sv
${AG_ROOT}/rtl/sense/ag_sense_isum.sv
${AG_ROOT}/rtl/sense/ag_sense_fe.sv
${AG_ROOT}/dv/unit/sense/tb_sense.sv
