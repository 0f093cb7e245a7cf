${AG_ROOT}/dv/c/model_cbs.c
${AG_ROOT}/dv/c/plant.c
${AG_ROOT}/dv/unit/cbs/cbs_ref.c
