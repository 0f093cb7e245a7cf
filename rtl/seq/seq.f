+incdir+${AG_ROOT}/rtl/common
${AG_ROOT}/rtl/common/ag_pkg.sv
${AG_ROOT}/rtl/seq/ag_ref_seq.sv
