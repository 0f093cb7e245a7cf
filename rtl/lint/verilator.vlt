`verilator_config

// The override record's field "abort" only matches a C++ keyword in the
// generated model's names; the generated code renames it, so no clash arises.
lint_off -rule SYMRSVDWORD -file "*rtl/common/ag_pkg.sv" -match "*abort*"

// Package constants name every format; not every build uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ag_pkg.sv"

// The assertion macros read the asynchronous reset in "disable iff"; that
// read is for simulation only and builds no logic.
lint_off -rule SYNCASYNCNET

// The fine reference and the compensator's saturation flag are unit outputs
// that no unit reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ag_top.sv" -match "*'vref_fine'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ag_top.sv" -match "*'comp_sat'*"

// The saturating adders are a class of the package, not a file of their own.
lint_off -rule DECLFILENAME -file "*rtl/common/ag_pkg.sv" -match "*sat_math*"
