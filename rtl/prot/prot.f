+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/prot/ag_prot.sv
