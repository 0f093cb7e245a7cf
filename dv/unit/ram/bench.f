// top: tb_ram_sp
+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/fakeram_256x64.sv
${AG_ROOT}/rtl/common/ag_ram_sp.sv
${AG_ROOT}/dv/unit/ram/tb_ram_sp.sv
