AG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export AG_ROOT

include $(AG_ROOT)/tools/tools.mk
export AG_SIM_CMD AG_SIM_RANDOM

TEST ?=
SEED ?=
SIM ?= default
AG_SIM = $(SIM)
export AG_SIM
JOBS ?= $(shell nproc)

RTL_LIST := $(AG_ROOT)/rtl/ag_top.f
BUILD := $(AG_ROOT)/build

.PHONY: all lint lint-verilator lint-slang test elab mutants ci clean

all: lint test elab

lint: lint-verilator lint-slang

# The RAM wrapper alone, with the macro model behind it
RAM_LIST := -f $(AG_ROOT)/rtl/common/common.f -f $(AG_ROOT)/rtl/common/macro_models.f

# The waivers of SYNCASYNCNET name the two reset nets that the assertions read
# in "disable iff". The second run checks that rule alone without the
# assertions and without waivers, so that a reset used in logic both ways is
# still reported.
lint-verilator:
	verilator --lint-only -Wall --top-module ag_top $(AG_ROOT)/rtl/lint/verilator.vlt -f $(RTL_LIST)
	verilator --lint-only -DSYNTHESIS -Wno-lint -Wno-style -Wno-SYMRSVDWORD -Wwarn-SYNCASYNCNET \
	  --top-module ag_top -f $(RTL_LIST)
	verilator --lint-only -Wall --top-module ag_ram_sp $(AG_ROOT)/rtl/lint/verilator.vlt $(RAM_LIST)

lint-slang:
	slang --top ag_top -Wextra -Wpedantic -f $(RTL_LIST)
	slang --top ag_ram_sp -Wextra -Wpedantic $(RAM_LIST)

TEST_BUILD ?= $(BUILD)/tests
# File for each test's verdict, seed and seconds, which make mutants can take as its baseline
TEST_RESULTS ?=

test:
	python3 $(AG_ROOT)/dv/scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) --build $(TEST_BUILD) \
	  $(if $(TEST),--test '$(TEST)') $(if $(SEED),--seed $(SEED)) $(if $(TEST_RESULTS),--results $(TEST_RESULTS))

# FALSE TRIGGERS
# Steady state with converter impairments in shards of half a million voltage
# samples. The shards report their counts, and the total over all of them is
# printed and held to the limit of fewer than one trip per million samples.
# A kill during the run fails it as well. false-triggers adds equal outlier
# pairs to the stimulus, and false-triggers-req runs the requirement's own
# stimulus, with every outlier placed independently.
FALSE_TRIGGER_BUILD ?= $(BUILD)/false_triggers
FALSE_TRIGGER_REQ_BUILD ?= $(BUILD)/false_triggers_req

# $(1) list of shards, $(2) build folder
define false_trigger_run
	python3 $(AG_ROOT)/dv/scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) \
	  --build $(2) --list $(1) \
	  --known /dev/null --timeout 7200; status=$$?; \
	for shard in $$(awk '!/^[[:space:]]*(#|$$)/ {print $$1}' $(1)); do \
	  cat $(2)/logs/$$shard.log; done | awk '/^false-trigger count:/ \
	  { trips += $$4; events += $$6; samples += $$8; shards++ } /^false-trigger kills:/ { kills += $$3 } \
	  END { if (shards == 0 || samples == 0) { print "false triggers: no shard reported"; exit 1 } \
	        printf "false triggers: %d trips, %d events and %d kills in %d samples over %d shards, %.3g trips per million (limit 1)\n", \
	          trips, events, kills, samples, shards, 1e6 * trips / samples; \
	        exit (trips * 1e6 < samples && events * 1e6 < samples && kills == 0) ? 0 : 1 }' \
	  && exit $$status
endef

.PHONY: false-triggers false-triggers-req

false-triggers:
	$(call false_trigger_run,$(AG_ROOT)/dv/tests/false_triggers.list,$(FALSE_TRIGGER_BUILD))

false-triggers-req:
	$(call false_trigger_run,$(AG_ROOT)/dv/tests/false_triggers_req.list,$(FALSE_TRIGGER_REQ_BUILD))

# PERFORMANCE, SECOND DRAW
# Eight more shards of 25 seeded steps on seeds that the performance run in
# the test list does not use. Every step's scoring is printed, and the total
# is held to 95% of the 200 steps met.
PERF_DRAW2_BUILD ?= $(BUILD)/perf_draw2
PERF_DRAW2_LIST := $(AG_ROOT)/dv/tests/perf_draw2.list

.PHONY: perf-draw2

perf-draw2:
	python3 $(AG_ROOT)/dv/scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) \
	  --build $(PERF_DRAW2_BUILD) --list $(PERF_DRAW2_LIST) --known /dev/null --timeout 7200; \
	shards=$$(awk '!/^[[:space:]]*(#|$$)/ {print $$1}' $(PERF_DRAW2_LIST)); \
	for shard in $$shards; do grep -h -e '^shard [0-9]* step [0-9]*: [0-9.]* A to' \
	  $(PERF_DRAW2_BUILD)/logs/$$shard.log; done; \
	for shard in $$shards; do grep -h -E "^$$shard: [0-9]+ steps run of" \
	  $(PERF_DRAW2_BUILD)/logs/$$shard.log || echo "$$shard: no summary"; done | awk \
	  '/steps run of/ { run += $$2; planned += $$6; misses += $$7; shards++ } /no summary/ { silent++ } \
	  END { printf "performance, second draw: %d misses in %d steps over %d shards, %d allowed (95%% of %d)\n", \
	          misses, planned, shards, int(0.05 * planned), planned; \
	        if (silent > 0) print "performance, second draw: " silent " shards gave no summary"; \
	        exit (silent == 0 && shards == 8 && planned == 200 && misses <= 0.05 * planned) ? 0 : 1 }'

elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(AG_ELAB_CMD)

MUTANT_BUILD ?= $(BUILD)/mutants
MUTANT_ARGS ?=

mutants:
	python3 $(AG_ROOT)/dv/scripts/mutants.py run --jobs $(JOBS) --build $(MUTANT_BUILD) $(MUTANT_ARGS)

ci:
	bash $(AG_ROOT)/.ci/run

clean:
	rm -rf $(BUILD)

# SYNTHESIS AND LAYOUT
# Cells of the kit at the slow (SS) and fast (FF) corners, regular threshold only.
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_FAST_LIBS := $(subst _SS_,_FF_,$(ASAP7_SLOW_LIBS))

# The capture buffer's SRAM macro, timed from its own Liberty at both corners
RAM_MACRO := fakeram_256x64
RAM_MACRO_LIB := $(ASAP7_DIR)/lib/NLDM/$(RAM_MACRO).lib

SYNTH_DIR ?= $(BUILD)/synth
SYNTH_EXTRA_BOXES ?=
SYNTH_KEEP_MODULES ?=
PNR_DIR ?= $(BUILD)/pnr
PNR_SYNTH_DIR ?= $(BUILD)/pnr_synth
PNR_RESULTS := $(PNR_DIR)/results/asap7/ag_top/base
# Copies of the reset synchronizer's last stage in the top, one for each unit
RESET_COPIES := 13
NUM_CORES ?= $(shell nproc)

.PHONY: synth synth-netlist pnr pnr-equiv

# Synthesis fails on negative setup slack. The layout starts from the netlist
# alone and gives its own verdict, so it also runs while a unit misses.
synth: export AG_STA_OUT = $(SYNTH_DIR)
synth: export AG_STA_NETLIST = $(SYNTH_DIR)/ag_top.v
synth: export AG_STA_TOP = ag_top
synth: export AG_STA_SDC = $(AG_ROOT)/syn/ag_top.sdc
synth: export AG_STA_RESET_CELLS = u_reset_sync*
synth: export AG_STA_SPEF =
synth: export AG_STA_SLOW_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
synth: export AG_STA_FAST_LIBS = $(ASAP7_FAST_LIBS) $(RAM_MACRO_LIB)
synth: synth-netlist
	cd $(SYNTH_DIR) && sta -no_splash -exit $(AG_ROOT)/syn/sta_corners.tcl > sta.log 2>&1 \
	  || { tail -n 20 sta.log; exit 1; }
	python3 $(AG_ROOT)/syn/synth_report.py --synth $(SYNTH_DIR)/synth_summary.txt \
	  --sta $(SYNTH_DIR)/sta_summary.txt --output $(SYNTH_DIR)/report.txt --check

# SYNTH_KEEP_MODULES names modules that stay modules of their own, with the
# ports of their text; without it the netlist is flat.
synth-netlist: export AG_SYNTH_FILE_LIST = $(RTL_LIST)
synth-netlist: export AG_SYNTH_SDC = $(AG_ROOT)/syn/ag_top.sdc
synth-netlist: export AG_SYNTH_OUT = $(SYNTH_DIR)
synth-netlist: export AG_SYNTH_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
synth-netlist: export AG_SYNTH_BLACKBOXES = $(RAM_MACRO) $(SYNTH_EXTRA_BOXES)
synth-netlist: export AG_SYNTH_KEEP_MODULES = $(SYNTH_KEEP_MODULES)
synth-netlist: export AG_SYNTH_TECH_LEF = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef
synth-netlist: export AG_SYNTH_CELL_LEF = $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
synth-netlist: export AG_SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
synth-netlist: export AG_SYNTH_TIE_HIGH = TIEHIx1_ASAP7_75t_R H
synth-netlist: export AG_SYNTH_TIE_LOW = TIELOx1_ASAP7_75t_R L
synth-netlist: export AG_SYNTH_THREADS = $(NUM_CORES)
synth-netlist:
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && rm -f ag_top.v ag_top_ref.v synth_summary.txt sta_summary.txt report.txt
	cd $(SYNTH_DIR) && $(AG_SYNTH_CMD) > synth.log 2>&1 || { tail -n 20 synth.log; exit 1; }

# LAYOUT WITH THE UNIT HIERARCHY
# The whole design is laid out at once, so that the paths between units are
# timed, but synthesis keeps every module that make equiv proves alone (the
# units, the reset synchronizer and the parts of ag_tdet and ag_cbs) as a
# module with the ports of its text. The flow keeps that hierarchy through
# layout, puts every buffer, clock tree and new gate on one side of a module's
# port and adds no port, and writes the routed netlist with its modules. The
# flow runs every stage anew on each call. Its netlist is timed at both
# corners, and then proved against the RTL in the same parts as make equiv:
# each kept module against its RTL with its kept children as black boxes, and
# the top with its thirteen units as black boxes. Every check runs with the
# checker's rule against new pulses on clocks and resets, and one that ends in
# anything but a proof fails the target, also when the checker gives no
# answer. The checker's hints come from a synthesis of each module alone. A
# module of EQUIV_BY_PARAMETERS is kept in a variant for each place, and each
# variant is proved against its RTL with the parameters of that place.
PNR_UNIT_MODULES = $(EQUIV_UNITS) $(TDET_PARTS) ag_cbs_seq $(CBS_SEQ_PARTS) ag_cbs_solver \
  $(CBS_SOLVER_PARTS) $(EQUIV_BY_PARAMETERS)
PNR_EQUIV_DIR = $(PNR_DIR)/equivalence

pnr: export AG_STA_OUT = $(PNR_DIR)
pnr: export AG_STA_NETLIST = $(PNR_RESULTS)/6_final.v
pnr: export AG_STA_SPEF = $(PNR_RESULTS)/6_final.spef
pnr: export AG_STA_TOP = ag_top
pnr: export AG_STA_SDC = $(PNR_RESULTS)/6_final.sdc
pnr: export AG_STA_SLOW_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
pnr: export AG_STA_FAST_LIBS = $(ASAP7_FAST_LIBS) $(RAM_MACRO_LIB)
pnr:
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	$(MAKE) synth-netlist SYNTH_DIR=$(PNR_SYNTH_DIR) SYNTH_KEEP_MODULES="$(PNR_UNIT_MODULES)"
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(AG_ROOT)/syn/config.mk \
	  WORK_HOME=$(PNR_DIR) AG_SYNTH_DIR=$(PNR_SYNTH_DIR) OPENROAD_EXE=$(AG_PNR_EXE) $(AG_PNR_FLOW_VARS) \
	  NUM_CORES=$(NUM_CORES) > $(PNR_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	cd $(PNR_DIR) && sta -no_splash -threads $(NUM_CORES) -exit $(AG_ROOT)/syn/sta_corners.tcl > sta.log 2>&1 \
	  || { tail -n 20 sta.log; exit 1; }
	$(MAKE) pnr-equiv || true
	python3 $(AG_ROOT)/syn/pnr_report.py --logs $(PNR_DIR)/logs/asap7/ag_top/base \
	  --sta $(PNR_DIR)/sta_summary.txt --equivalence $(PNR_EQUIV_DIR) \
	  --checks "$(EQUIV_CHECKS) ag_top" --output $(PNR_DIR)/report.txt

# The routed equivalence alone, on the netlist of the last make pnr. EQUIV_CHECKS
# and EQUIV_TOP=no narrow it to some checks, as for make equiv.
pnr-equiv: export AG_SYNTH_FILE_LIST = $(RTL_LIST)
pnr-equiv: export AG_SYNTH_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
pnr-equiv: export AG_SYNTH_TECH_LEF = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef
pnr-equiv: export AG_SYNTH_CELL_LEF = $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
pnr-equiv: export AG_SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
pnr-equiv: export AG_SYNTH_TIE_HIGH = TIEHIx1_ASAP7_75t_R H
pnr-equiv: export AG_SYNTH_TIE_LOW = TIELOx1_ASAP7_75t_R L
pnr-equiv: export AG_SYNTH_THREADS = $(NUM_CORES)
pnr-equiv: export AG_EQUIV_NETLIST = $(PNR_RESULTS)/6_final.v
pnr-equiv: export AG_EQUIV_THREADS = $(NUM_CORES)
pnr-equiv: export AG_EQUIV_BUDGET = $(EQUIV_BUDGET)
pnr-equiv: export AG_EQUIV_UNIT_CMD := $(AG_EQUIV_UNIT_CMD)
pnr-equiv: export AG_EQUIV_SETS_CMD := $(AG_EQUIV_SETS_CMD)
pnr-equiv:
	@mkdir -p $(PNR_EQUIV_DIR)
	@failed=""; \
	for check in $(EQUIV_CHECKS) $(if $(filter yes,$(EQUIV_TOP)),ag_top); do \
	  boxes=""; sdc=$(AG_ROOT)/syn/ag_unit.sdc; parameters=""; \
	  for spec in $(EQUIV_PARTS); do \
	    if [ "$${spec%%:*}" = "$$check" ]; then boxes=$$(echo $${spec#*:} | tr , ' '); fi; \
	  done; \
	  for spec in $(EQUIV_PARAMETERS); do \
	    if [ "$${spec%%:*}" = "$$check" ]; then parameters=$$(echo $${spec#*:} | tr , ' '); fi; \
	  done; \
	  if [ $$check = ag_top ]; then boxes="$(EQUIV_UNITS)"; sdc=$(AG_ROOT)/syn/ag_top.sdc; fi; \
	  case " $(EQUIV_BY_PARAMETERS) " in \
	    *" $$check "*) AG_SYNTH_SDC=$$sdc AG_SYNTH_BLACKBOXES="$(RAM_MACRO)" \
	      bash $(AG_ROOT)/syn/equiv_by_parameters.sh $$check $(PNR_EQUIV_DIR)/$$check || failed="$$failed $$check";; \
	    *) AG_SYNTH_SDC=$$sdc AG_SYNTH_BLACKBOXES="$(RAM_MACRO) $$boxes" AG_EQUIV_PARAMETERS="$$parameters" \
	      $(AG_EQUIV_UNIT_CMD) $$check $(PNR_EQUIV_DIR)/$$check || failed="$$failed $$check";; \
	  esac; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-equiv: not proved:$$failed"; exit 1; fi; \
	echo "pnr-equiv: proved: $(strip $(EQUIV_CHECKS) $(if $(filter yes,$(EQUIV_TOP)),ag_top))"

# FORMAL PROOFS
# Every job runs to the end. sby exits non-zero on a failed, undecided or
# timed-out task, and the target fails once all jobs have run.
FORMAL_JOBS := gate_guard dpwm prot transient evcap_log capture

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	@failed=""; \
	for job in $(FORMAL_JOBS); do \
	  if (cd $(AG_ROOT)/formal && sby -f --prefix $(BUILD)/formal/$$job $$job.sby) \
	      > $(BUILD)/formal/$$job.log 2>&1; then :; else failed="$$failed $$job"; fi; \
	  grep -h -e "DONE" -e "failed assertion" -e "Elapsed clock" $(BUILD)/formal/$$job.log; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed:$$failed"; exit 1; fi; \
	echo "formal: all jobs passed"

# COVERAGE
# Every registered test runs in Verilator. The coverage tool merges the
# databases, and a line or branch of an RTL file counts as hit when any
# instance of its module hit it. Lines and branches are held to 90% each, and
# every planned cover point must be hit. Each Verilator build compiles with
# BUILD_JOBS jobs, one for each core unless set.
.PHONY: coverage

COVERAGE_BUILD ?= $(BUILD)/coverage
BUILD_JOBS ?= $(shell nproc)

coverage:
	python3 $(AG_ROOT)/dv/scripts/coverage.py --jobs $(JOBS) --build-jobs $(BUILD_JOBS) \
	  --build $(COVERAGE_BUILD) $(if $(TEST),--test '$(TEST)')

# GATE-LEVEL SIMULATION
# The synthesized netlist runs the black-box top-level tests of dv/gls/tests.list
# from an unknown start, with the kit's cell models and a watch for unknown values
# on the control outputs. Known issues excuse no failure here, and a test whose
# log lacks the watch's summary fails too.
GLS_DIR ?= $(BUILD)/gls
GLS_NETLIST ?= $(SYNTH_DIR)/ag_top.v
GLS_CELLS := $(addprefix $(ASAP7_DIR)/verilog/stdcell/, asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GLS_LIST ?= $(AG_ROOT)/dv/gls/tests.list
GLS_TIMEOUT ?= 900
GLS_TESTS = $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' $(GLS_LIST))

.PHONY: gls

gls: export AG_GLS_DIR = $(GLS_DIR)
gls: export AG_GLS_NETLIST = $(GLS_NETLIST)
gls:
	@for file in $(GLS_NETLIST) $(GLS_CELLS); do \
	  if [ ! -f $$file ]; then echo "gls: missing $$file"; exit 1; fi; \
	done
	python3 $(AG_ROOT)/dv/gls/blackbox_top.py --source $(AG_ROOT)/dv/tb/tb_top.sv \
	  --output $(GLS_DIR)/tb_top.sv --tests $(GLS_TESTS)
	AG_SIM_CMD='$(AG_SIM_CMD) $(AG_GLS_FLAGS)' AG_SIM_RANDOM= \
	  python3 $(AG_ROOT)/dv/scripts/run_tests.py --list $(GLS_LIST) --known /dev/null \
	  --build $(GLS_DIR)/tests --jobs $(JOBS) --timeout $(GLS_TIMEOUT)
	@for test in $(GLS_TESTS); do \
	  summary=$$(grep -h '^x check: outputs' $(GLS_DIR)/tests/logs/$$test.log); \
	  if [ -z "$$summary" ]; then echo "$$test: no x check summary"; exit 1; fi; \
	  echo "$$test: $$summary"; \
	done

# EQUIVALENCE BY UNIT
# Every unit and the reset synchronizer are synthesized alone and proved against
# their RTL, and then the top with all of them as black boxes. A unit that gives
# no answer whole is proved in parts: each part alone, and then the unit with
# its parts as black boxes (EQUIV_PARTS, unit:part,part). Every part must be in
# EQUIV_CHECKS. Each check runs with the checker's rule against new pulses on
# clocks and resets. A check that ends in anything but a proof fails the target,
# also when the checker gives no answer. EQUIV_CHECKS and EQUIV_TOP=no narrow a
# run to some checks.
EQUIV_DIR ?= $(BUILD)/equiv
EQUIV_BUDGET ?= 3600
EQUIV_UNITS := ag_reset_sync ag_regs ag_sense_fe ag_plant_terms ag_ref_seq ag_comp ag_tdet \
  ag_cbs ag_pest ag_evcap ag_phase_mgr ag_dpwm ag_prot
TDET_PARTS := ag_tdet_window ag_tdet_observer ag_tdet_capfit
CBS_SEQ_PARTS := ag_cbs_seq_zero
CBS_SOLVER_PARTS := ag_cbs_solver_terms ag_cbs_solver_carrier ag_cbs_solver_state \
  ag_cbs_solver_offsets ag_cbs_solver_window ag_cbs_solver_average ag_cbs_solver_sqrt \
  ag_cbs_solver_instants \
  ag_cbs_solver_hold ag_cbs_solver_end ag_cbs_solver_crossing ag_cbs_solver_result
comma := ,
empty :=
space := $(empty) $(empty)
# The solver's multiplier is proved alone once for each set of parameters
# that the design gives it (EQUIV_BY_PARAMETERS), and the parts that hold it
# are proved with it as a black box. Proved inside them, the part products
# that the layout's repair rebuilt left the checker with no answer.
EQUIV_BY_PARAMETERS := ag_cbs_solver_mul
CBS_MUL_PARENTS := ag_cbs_solver_terms ag_cbs_solver_state ag_cbs_solver_offsets \
  ag_cbs_solver_window ag_cbs_solver_average ag_cbs_solver_instants ag_cbs_solver_hold \
  ag_cbs_solver_end ag_cbs_solver_crossing
EQUIV_PARTS := ag_tdet:$(subst $(space),$(comma),$(TDET_PARTS)) ag_cbs:ag_cbs_seq,ag_cbs_solver \
  ag_cbs_seq:$(subst $(space),$(comma),$(CBS_SEQ_PARTS)) \
  ag_cbs_solver:$(subst $(space),$(comma),$(CBS_SOLVER_PARTS)) \
  $(addsuffix :ag_cbs_solver_mul,$(CBS_MUL_PARENTS))
EQUIV_CHECKS ?= ag_reset_sync ag_regs ag_sense_fe ag_plant_terms ag_ref_seq ag_comp \
  $(TDET_PARTS) ag_tdet $(CBS_SEQ_PARTS) ag_cbs_seq ag_cbs_solver_mul $(CBS_SOLVER_PARTS) ag_cbs_solver \
  ag_cbs ag_pest ag_evcap ag_phase_mgr ag_dpwm ag_prot
EQUIV_TOP ?= yes
# Parameters that the top gives a checked module (module:name=value,..); the
# module is checked with them, as it stands in the design
EQUIV_PARAMETERS := ag_reset_sync:Copies=$(RESET_COPIES)

.PHONY: equiv

equiv: export AG_SYNTH_FILE_LIST = $(RTL_LIST)
equiv: export AG_SYNTH_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
equiv: export AG_SYNTH_TECH_LEF = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef
equiv: export AG_SYNTH_CELL_LEF = $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
equiv: export AG_SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
equiv: export AG_SYNTH_TIE_HIGH = TIEHIx1_ASAP7_75t_R H
equiv: export AG_SYNTH_TIE_LOW = TIELOx1_ASAP7_75t_R L
equiv: export AG_SYNTH_THREADS = $(NUM_CORES)
equiv: export AG_EQUIV_THREADS = $(NUM_CORES)
equiv: export AG_EQUIV_BUDGET = $(EQUIV_BUDGET)
equiv: export AG_EQUIV_UNIT_CMD := $(AG_EQUIV_UNIT_CMD)
equiv: export AG_EQUIV_SETS_CMD := $(AG_EQUIV_SETS_CMD)
equiv:
	@mkdir -p $(EQUIV_DIR)
	@failed=""; \
	for spec in $(EQUIV_PARTS) $(if $(filter yes,$(EQUIV_TOP)),ag_top:$(subst $(space),$(comma),$(EQUIV_UNITS))); do \
	  case " $(EQUIV_CHECKS) ag_top " in *" $${spec%%:*} "*) ;; *) continue;; esac; \
	  for part in $$(echo $${spec#*:} | tr , ' '); do \
	    case " $(EQUIV_CHECKS) " in *" $$part "*) ;; \
	      *) echo "equiv: $$part, a part of $${spec%%:*}, is not checked"; failed="$$failed $$part";; \
	    esac; \
	  done; \
	done; \
	for check in $(EQUIV_CHECKS); do \
	  boxes=""; parameters=""; \
	  for spec in $(EQUIV_PARTS); do \
	    if [ "$${spec%%:*}" = "$$check" ]; then boxes=$$(echo $${spec#*:} | tr , ' '); fi; \
	  done; \
	  for spec in $(EQUIV_PARAMETERS); do \
	    if [ "$${spec%%:*}" = "$$check" ]; then parameters=$$(echo $${spec#*:} | tr , ' '); fi; \
	  done; \
	  case " $(EQUIV_BY_PARAMETERS) " in \
	    *" $$check "*) AG_SYNTH_SDC=$(AG_ROOT)/syn/ag_unit.sdc AG_SYNTH_BLACKBOXES="$(RAM_MACRO)" \
	      bash $(AG_ROOT)/syn/equiv_by_parameters.sh $$check $(EQUIV_DIR)/$$check || failed="$$failed $$check";; \
	    *) AG_SYNTH_SDC=$(AG_ROOT)/syn/ag_unit.sdc AG_SYNTH_BLACKBOXES="$(RAM_MACRO) $$boxes" \
	      AG_EQUIV_PARAMETERS="$$parameters" \
	      $(AG_EQUIV_UNIT_CMD) $$check $(EQUIV_DIR)/$$check || failed="$$failed $$check";; \
	  esac; \
	done; \
	if [ "$(EQUIV_TOP)" = yes ]; then \
	  AG_SYNTH_SDC=$(AG_ROOT)/syn/ag_top.sdc AG_SYNTH_BLACKBOXES="$(RAM_MACRO) $(EQUIV_UNITS)" \
	    $(AG_EQUIV_UNIT_CMD) ag_top $(EQUIV_DIR)/ag_top || failed="$$failed ag_top"; \
	fi; \
	if [ -n "$$failed" ]; then echo "equiv: not proved:$$failed"; exit 1; fi; \
	echo "equiv: proved: $(strip $(EQUIV_CHECKS) $(if $(filter yes,$(EQUIV_TOP)),ag_top))"
