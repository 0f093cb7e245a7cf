${AG_ROOT}/rtl/tdet/ag_tdet_divide.sv
${AG_ROOT}/rtl/tdet/ag_tdet_window.sv
${AG_ROOT}/rtl/tdet/ag_tdet_observer.sv
${AG_ROOT}/rtl/tdet/ag_tdet_capfit.sv
${AG_ROOT}/rtl/tdet/ag_tdet.sv
