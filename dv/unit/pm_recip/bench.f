// top: tb_pm_recip
// dut: ag_pm_recip
--timescale 1ns/1ps
${AG_ROOT}/rtl/pm/ag_pm_recip.sv
${AG_ROOT}/dv/unit/pm_recip/tb_pm_recip.sv
