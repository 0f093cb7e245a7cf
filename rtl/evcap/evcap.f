${AG_ROOT}/rtl/evcap/ag_evcap_log.sv
${AG_ROOT}/rtl/evcap/ag_evcap_cap.sv
${AG_ROOT}/rtl/evcap/ag_evcap.sv
