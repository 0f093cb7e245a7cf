`verilator_config

// Only the RTL is measured
coverage_off -file "*/dv/*"

// Synthesis puts the SRAM macro in place of this model
coverage_off -file "*/rtl/common/fakeram_256x64.sv"
