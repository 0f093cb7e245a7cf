${AG_ROOT}/dv/unit/sense/sense_model.c
