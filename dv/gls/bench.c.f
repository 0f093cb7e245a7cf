${AG_ROOT}/dv/c/plant.c
${AG_ROOT}/dv/c/adc.c
${AG_ROOT}/dv/c/tb_rig.c
${AG_ROOT}/dv/c/tb_regs.c
${AG_ROOT}/dv/c/tb_cases.c
${AG_ROOT}/dv/c/model_comp.c
${AG_ROOT}/dv/c/model_ctrl.c
${AG_ROOT}/dv/c/model_dpi.c
${AG_ROOT}/dv/c/model_selftest.c
${AG_ROOT}/dv/c/tb_tob.c
${AG_ROOT}/dv/c/model_cbs.c
${AG_ROOT}/dv/c/model_event.c
${AG_ROOT}/dv/c/model_event_dpi.c
${AG_ROOT}/dv/c/model_tdet.c
