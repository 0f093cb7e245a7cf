${AG_ROOT}/rtl/sense/ag_sense_chan.sv
${AG_ROOT}/rtl/sense/ag_sense_hampel.sv
${AG_ROOT}/rtl/sense/ag_sense_queue.sv
${AG_ROOT}/rtl/sense/ag_sense_isum.sv
${AG_ROOT}/rtl/sense/ag_sense_fe.sv
