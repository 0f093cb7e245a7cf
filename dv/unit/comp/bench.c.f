${AG_ROOT}/dv/unit/comp/comp_ref.c
