${AG_ROOT}/dv/c/plant.c
${AG_ROOT}/dv/c/adc.c
${AG_ROOT}/dv/c/model_tdet.c
${AG_ROOT}/dv/unit/tdet/tdet_rig.c
