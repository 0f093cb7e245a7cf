`verilator_config

// The override record's field "abort" only matches a C++ keyword in the
// generated model's names; the generated code renames it, so no clash arises.
lint_off -rule SYMRSVDWORD -file "*/rtl/common/ag_pkg.sv" -match "*abort*"
