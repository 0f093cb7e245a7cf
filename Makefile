AG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export AG_ROOT

include $(AG_ROOT)/tools/tools.mk
export AG_SIM_CMD

TEST ?=
SEED ?=
SIM ?= default
JOBS ?= $(shell nproc)

RTL_LIST := $(AG_ROOT)/rtl/ag_top.f
BUILD := $(AG_ROOT)/build

.PHONY: all lint lint-verilator lint-slang test elab mutants ci clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module ag_top $(AG_ROOT)/rtl/lint/verilator.vlt -f $(RTL_LIST)

lint-slang:
	slang --top ag_top -Wextra -Wpedantic -f $(RTL_LIST)

test:
	python3 $(AG_ROOT)/dv/scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) \
	  $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

elab:
	mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(AG_ELAB_CMD)

mutants:
	python3 $(AG_ROOT)/dv/scripts/mutants.py run --jobs $(JOBS)

ci:
	bash $(AG_ROOT)/.ci/run

clean:
	rm -rf $(BUILD)
