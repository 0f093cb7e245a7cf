`verilator_config

// The override record's field "abort" only matches a C++ keyword in the
// generated model's names; the generated code renames it, so no clash arises.
lint_off -rule SYMRSVDWORD -file "*rtl/common/ag_pkg.sv" -match "*abort*"

// Package constants name every format; not every build uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ag_pkg.sv"

// The top's assertions read the pin reset in "disable iff". That read is for
// simulation only and builds no logic.
lint_off -rule SYNCASYNCNET -file "*rtl/top/ag_top.sv" -match "*'rst_ni'*"

// The units' assertions read their copies of the released reset in "disable
// iff" in the same way. The register file also reads its copy as data, as
// PREADY, which holds a transfer that meets the reset, but the rule does not
// report that read. Without the assertions this signal gives no warning.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ag_reset_sync.sv" -match "*'ag_top.u_reset_sync.release_q'*"

// The fine reference and the compensator's saturation flag are unit outputs
// that no unit reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ag_top.sv" -match "*'vref_fine'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ag_top.sv" -match "*'comp_sat'*"

// The saturating adders are a class of the package, not a file of their own.
lint_off -rule DECLFILENAME -file "*rtl/common/ag_pkg.sv" -match "*sat_math*"
