export PLATFORM = asap7
export DESIGN_NAME = ag_top
export DESIGN_NICKNAME = ag_top

ifeq ($(AG_ROOT),)
AG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
AG_SYNTH_DIR ?= $(AG_ROOT)/build/synth

# DESIGN
# The flow takes the netlist of synthesis as it stands and synthesizes nothing itself.
export SYNTH_NETLIST_FILES = $(AG_SYNTH_DIR)/ag_top.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(AG_ROOT)/syn/ag_top.sdc
# The netlist holds the units as modules, and OpenROAD keeps them through
# every step and in the routed netlist, so that each can be proved alone.
export OPENROAD_HIERARCHICAL = 1

# MACROS
# The capture buffer sits on four 256 x 64 SRAMs from the kit.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# TIMING REPAIR
export TNS_END_PERCENT = 100

# Setup is repaired to 50 ps. Repaired to zero, the hold buffers on the
# register bus inputs and the routes that followed left the paths from
# apb_paddr_i into u_regs 35 ps short at the slow corner.
export SETUP_SLACK_MARGIN = 50

# Hold is repaired to 10 ps, in the kit's time unit, because the capture
# buffer's write data reached the SRAM macros 1.1 ps short of hold at the fast
# corner after routing when it was repaired to zero.
export HOLD_SLACK_MARGIN = 10
export PRE_FLOORPLAN_TCL = $(AG_ROOT)/syn/floorplan_pre.tcl

# FINISHING
# The kit's fake memories have no GDS of their own.
export GDS_ALLOW_EMPTY = fake.*
