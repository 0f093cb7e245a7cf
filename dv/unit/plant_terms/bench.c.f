${AG_ROOT}/dv/unit/plant_terms/plant_ref.c
