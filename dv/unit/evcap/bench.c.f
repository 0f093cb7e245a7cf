${AG_ROOT}/dv/unit/evcap/evcap_model.c
