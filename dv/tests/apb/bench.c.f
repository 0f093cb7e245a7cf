${AG_ROOT}/dv/tests/apb/apb_header.c
