${AG_ROOT}/dv/unit/pest/pest_rig.c
