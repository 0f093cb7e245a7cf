${AG_ROOT}/rtl/pest/ag_pest_pkg.sv
${AG_ROOT}/rtl/pest/ag_pest_divide.sv
${AG_ROOT}/rtl/pest/ag_pest_measure.sv
${AG_ROOT}/rtl/pest/ag_pest_update.sv
${AG_ROOT}/rtl/pest/ag_pest.sv
