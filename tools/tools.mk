# Commands of the team's tools, included by the Makefile.

# Simulator: compile and run in one call; the runner appends C sources and plusargs
AG_SIM_CMD = poppy sim -f {filelist} --top {top} --seed {seed} --c-include $(AG_ROOT)/sw --c-include $(AG_ROOT)/dv/c

# Elaboration check of the whole design by the synthesis tool's lint
AG_ELAB_CMD = gatesyn lint --top ag_top --rules chip --no-latches -f $(AG_ROOT)/rtl/ag_top.f

AG_SIM_VERSION_CMD = poppy --version
AG_SYNTH_VERSION_CMD = gatesyn --version
