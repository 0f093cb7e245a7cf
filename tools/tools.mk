# Commands of the team's tools, included by the Makefile.

# Simulator: compile and run in one call; the runner appends C sources and plusargs
AG_SIM_CMD = poppy sim -f {filelist} --top {top} --seed {seed} --c-include $(AG_ROOT)/sw --c-include $(AG_ROOT)/dv/c

# Elaboration check of the whole design by the synthesis tool's lint
AG_ELAB_CMD = gatesyn lint --top ag_top --rules chip --no-latches -f $(AG_ROOT)/rtl/ag_top.f

AG_SIM_VERSION_CMD = poppy --version
AG_SYNTH_VERSION_CMD = gatesyn --version

# Synthesis of the whole design: a gatesyn script whose settings come from AG_SYNTH_* in the
# environment. It writes the netlist, the reports, a plain summary and the inner stages that
# guide the equivalence check.
AG_SYNTH_CMD = gatesyn $(AG_ROOT)/tools/synth.tcl

# Router: the stock OpenROAD flow runs with laypnr in place of openroad
AG_PNR_EXE = $(shell command -v laypnr)
AG_PNR_VERSION_CMD = laypnr -version
# Settings of the router's own, which the floorplan step's hook sources (syn/floorplan_pre.tcl)
AG_PNR_FLOW_VARS = AG_PNR_SETTINGS=$(AG_ROOT)/tools/pnr_settings.tcl

AG_EQUIV_VERSION_CMD = eqcheck --version

# Random two-state start of the unit under test named by a bench's "// dut:" line
AG_SIM_RANDOM = --two-state=random:{seed} --two-state-module {dut}

# Gate-level simulation: cell models without timing, four-state from X
AG_GLS_FLAGS = -nospecify

# Equivalence of one module, synthesized alone with synth.tcl or given as a netlist; arguments
# are the module and its build folder, and only exit code 0 passes
AG_EQUIV_UNIT_CMD = $(AG_ROOT)/tools/equiv_unit.sh

# Sets of parameters with which the design instantiates a module, for the checks of a module proved
# once a set; arguments are the module and a folder for the list
AG_EQUIV_SETS_CMD = $(AG_ROOT)/tools/parameter_sets.sh
