${AG_ROOT}/rtl/common/fakeram_256x64.sv
