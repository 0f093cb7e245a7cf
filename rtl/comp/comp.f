${AG_ROOT}/rtl/comp/ag_comp.sv
