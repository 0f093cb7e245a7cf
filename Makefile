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

lint-verilator:
	verilator --lint-only -Wall --top-module ag_top $(AG_ROOT)/rtl/lint/verilator.vlt -f $(RTL_LIST)
	verilator --lint-only -Wall --top-module ag_ram_sp $(AG_ROOT)/rtl/lint/verilator.vlt $(RAM_LIST)

lint-slang:
	slang --top ag_top -Wextra -Wpedantic -f $(RTL_LIST)
	slang --top ag_ram_sp -Wextra -Wpedantic $(RAM_LIST)

TEST_BUILD ?= $(BUILD)/tests

test:
	python3 $(AG_ROOT)/dv/scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) --build $(TEST_BUILD) \
	  $(if $(TEST),--test '$(TEST)') $(if $(SEED),--seed $(SEED))

# FALSE TRIGGERS
# Steady state with converter impairments in shards of half a million voltage
# samples. The shards report their counts, and the total over all of them is
# printed and held to the limit of fewer than one trip per million samples.
FALSE_TRIGGER_BUILD ?= $(BUILD)/false_triggers

.PHONY: false-triggers

false-triggers:
	python3 $(AG_ROOT)/dv/scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) \
	  --build $(FALSE_TRIGGER_BUILD) --list $(AG_ROOT)/dv/tests/false_triggers.list \
	  --known /dev/null --timeout 7200; status=$$?; \
	for shard in $$(awk '!/^[[:space:]]*(#|$$)/ {print $$1}' $(AG_ROOT)/dv/tests/false_triggers.list); do \
	  cat $(FALSE_TRIGGER_BUILD)/logs/$$shard.log; done | awk '/^false-trigger count:/ \
	  { trips += $$4; events += $$6; samples += $$8; shards++ } \
	  END { if (shards == 0 || samples == 0) { print "false triggers: no shard reported"; exit 1 } \
	        printf "false triggers: %d trips, %d events in %d samples over %d shards, %.3g per million (limit 1)\n", \
	          trips, events, samples, shards, 1e6 * trips / samples; \
	        exit (trips * 1e6 < samples && events * 1e6 < samples) ? 0 : 1 }' \
	  && exit $$status

elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(AG_ELAB_CMD)

mutants:
	python3 $(AG_ROOT)/dv/scripts/mutants.py run --jobs $(JOBS)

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
PNR_DIR ?= $(BUILD)/pnr
PNR_RESULTS := $(PNR_DIR)/results/asap7/ag_top/base
NUM_CORES ?= $(shell nproc)

.PHONY: synth pnr

synth: export AG_SYNTH_FILE_LIST = $(RTL_LIST)
synth: export AG_SYNTH_SDC = $(AG_ROOT)/syn/ag_top.sdc
synth: export AG_SYNTH_OUT = $(SYNTH_DIR)
synth: export AG_SYNTH_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
synth: export AG_SYNTH_BLACKBOXES = $(RAM_MACRO)
synth: export AG_SYNTH_TECH_LEF = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef
synth: export AG_SYNTH_CELL_LEF = $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
synth: export AG_SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
synth: export AG_SYNTH_TIE_HIGH = TIEHIx1_ASAP7_75t_R H
synth: export AG_SYNTH_TIE_LOW = TIELOx1_ASAP7_75t_R L
synth: export AG_SYNTH_THREADS = $(NUM_CORES)
synth: export AG_STA_OUT = $(SYNTH_DIR)
synth: export AG_STA_NETLIST = $(SYNTH_DIR)/ag_top.v
synth: export AG_STA_TOP = ag_top
synth: export AG_STA_SDC = $(AG_ROOT)/syn/ag_top.sdc
synth: export AG_STA_RESET_CELLS = u_reset_sync*
synth: export AG_STA_SPEF =
synth: export AG_STA_SLOW_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
synth: export AG_STA_FAST_LIBS = $(ASAP7_FAST_LIBS) $(RAM_MACRO_LIB)
synth:
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && rm -f ag_top.v ag_top_ref.v synth_summary.txt sta_summary.txt report.txt
	cd $(SYNTH_DIR) && $(AG_SYNTH_CMD) > synth.log 2>&1 || { tail -n 20 synth.log; exit 1; }
	cd $(SYNTH_DIR) && sta -no_splash -exit $(AG_ROOT)/syn/sta_corners.tcl > sta.log 2>&1 \
	  || { tail -n 20 sta.log; exit 1; }
	python3 $(AG_ROOT)/syn/synth_report.py --synth $(SYNTH_DIR)/synth_summary.txt \
	  --sta $(SYNTH_DIR)/sta_summary.txt --output $(SYNTH_DIR)/report.txt

# The flow runs every stage anew on each call, from the netlist of make synth.
pnr: export AG_STA_OUT = $(PNR_DIR)
pnr: export AG_STA_NETLIST = $(PNR_RESULTS)/6_final.v
pnr: export AG_STA_SPEF = $(PNR_RESULTS)/6_final.spef
pnr: export AG_STA_TOP = ag_top
pnr: export AG_STA_SDC = $(PNR_RESULTS)/6_final.sdc
pnr: export AG_STA_SLOW_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
pnr: export AG_STA_FAST_LIBS = $(ASAP7_FAST_LIBS) $(RAM_MACRO_LIB)
pnr: synth
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/equivalence/in/lib
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(AG_ROOT)/syn/config.mk \
	  WORK_HOME=$(PNR_DIR) AG_SYNTH_DIR=$(SYNTH_DIR) OPENROAD_EXE=$(AG_PNR_EXE) NUM_CORES=$(NUM_CORES) \
	  > $(PNR_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	cd $(PNR_DIR) && sta -no_splash -exit $(AG_ROOT)/syn/sta_corners.tcl > sta.log 2>&1 \
	  || { tail -n 20 sta.log; exit 1; }
	cp $(SYNTH_DIR)/ag_top_ref.v $(SYNTH_DIR)/ag_top_ref.v.boxes $(PNR_DIR)/equivalence/in/
	cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/equivalence/in/ag_top.v
	cp -r $(SYNTH_DIR)/stages $(PNR_DIR)/equivalence/in/stages
	cp $(ASAP7_SLOW_LIBS) $(PNR_DIR)/equivalence/in/lib/
	cd $(PNR_DIR)/equivalence && { $(AG_EQUIV_CMD) > equivalence.log 2>&1; echo $$? > exit_code; }
	python3 $(AG_ROOT)/syn/pnr_report.py --logs $(PNR_DIR)/logs/asap7/ag_top/base \
	  --sta $(PNR_DIR)/sta_summary.txt --equivalence $(PNR_DIR)/equivalence/exit_code \
	  --output $(PNR_DIR)/report.txt

# FORMAL PROOFS
# Every job runs to the end. sby exits non-zero on a failed, undecided or
# timed-out task, and the target fails once all jobs have run.
FORMAL_JOBS := gate_guard dpwm prot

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
# Every registered test runs in Verilator, and the RTL's line and branch
# coverage is merged and held against the target.
.PHONY: coverage

coverage:
	python3 $(AG_ROOT)/dv/scripts/coverage.py --jobs $(JOBS)

# GATE-LEVEL SIMULATION
# The synthesized netlist runs the black-box top-level tests of dv/gls/tests.list
# from an unknown start, with the kit's cell models and a watch for unknown values
# on the control outputs. Known issues excuse no failure here.
GLS_DIR := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/synth/ag_top.v
GLS_CELLS := $(addprefix $(ASAP7_DIR)/verilog/stdcell/, asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GLS_LIST := $(AG_ROOT)/dv/gls/tests.list
GLS_TESTS = $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' $(GLS_LIST))

.PHONY: gls

gls:
	@for file in $(GLS_NETLIST) $(GLS_CELLS); do \
	  if [ ! -f $$file ]; then echo "gls: missing $$file"; exit 1; fi; \
	done
	python3 $(AG_ROOT)/dv/gls/blackbox_top.py --source $(AG_ROOT)/dv/tb/tb_top.sv \
	  --output $(GLS_DIR)/tb_top.sv --tests $(GLS_TESTS)
	AG_SIM_CMD='$(AG_SIM_CMD) $(AG_GLS_FLAGS)' AG_SIM_RANDOM= \
	  python3 $(AG_ROOT)/dv/scripts/run_tests.py --list $(GLS_LIST) --known /dev/null \
	  --build $(GLS_DIR)/tests --jobs $(JOBS)
	@for test in $(GLS_TESTS); do \
	  echo "$$test: $$(grep -h '^x check' $(GLS_DIR)/tests/logs/$$test.log)"; \
	done

# EQUIVALENCE BY UNIT
# Each unit of the top is synthesized alone and proved against its RTL. The whole
# top is proved too, but with the checker's rule on reset glitches turned off,
# because it finds no partner of its own for the last reset synchronizer stage.
# Every clear and preset is driven from that stage through inverters and buffers
# alone. A run that does not end in a proof fails the target, also when the
# checker gives no answer.
EQUIV_DIR ?= $(BUILD)/equiv
EQUIV_UNITS := ag_regs ag_sense_fe ag_plant_terms ag_ref_seq ag_comp ag_phase_mgr ag_dpwm ag_prot

.PHONY: equiv

equiv: export AG_SYNTH_FILE_LIST = $(RTL_LIST)
equiv: export AG_SYNTH_LIBS = $(ASAP7_SLOW_LIBS) $(RAM_MACRO_LIB)
equiv: export AG_SYNTH_BLACKBOXES = $(RAM_MACRO)
equiv: export AG_SYNTH_TECH_LEF = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef
equiv: export AG_SYNTH_CELL_LEF = $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
equiv: export AG_SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
equiv: export AG_SYNTH_TIE_HIGH = TIEHIx1_ASAP7_75t_R H
equiv: export AG_SYNTH_TIE_LOW = TIELOx1_ASAP7_75t_R L
equiv: export AG_SYNTH_THREADS = $(NUM_CORES)
equiv: export AG_EQUIV_THREADS = $(NUM_CORES)
equiv:
	@mkdir -p $(EQUIV_DIR)
	@failed=""; \
	for unit in $(EQUIV_UNITS); do \
	  AG_SYNTH_SDC=$(AG_ROOT)/syn/ag_unit.sdc \
	    $(AG_EQUIV_UNIT_CMD) $$unit $(EQUIV_DIR)/$$unit || failed="$$failed $$unit"; \
	done; \
	AG_SYNTH_SDC=$(AG_ROOT)/syn/ag_top.sdc AG_EQUIV_CONTROL_RULE=off \
	  $(AG_EQUIV_UNIT_CMD) ag_top $(EQUIV_DIR)/ag_top || failed="$$failed ag_top"; \
	if [ -n "$$failed" ]; then echo "equiv: not proved:$$failed"; exit 1; fi; \
	echo "equiv: all proved"
