// top: tb_evcap
// dut: ag_evcap
--timescale 1ns/1ps
-f ${AG_ROOT}/rtl/common/common.f
-f ${AG_ROOT}/rtl/common/macro_models.f
${AG_ROOT}/rtl/evcap/ag_evcap_log.sv
${AG_ROOT}/rtl/evcap/ag_evcap_cap.sv
${AG_ROOT}/rtl/evcap/ag_evcap.sv
${AG_ROOT}/dv/unit/evcap/tb_evcap.sv
