# Aragonite-D2D build, lint, elaboration and tests
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/ag_top.f
JOBS ?= $(shell nproc)

.PHONY: ci all lint lint-verilator lint-slang elab test test-unit test-top mutants mutants-ci model synth clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl -y dv/models rtl/lint.vlt -f $(RTL_F) --top-module ag_top

lint-slang:
	slang -Irtl -f $(RTL_F) dv/models/fakeregfile_128x64.sv dv/models/fakeram7_128x64.sv --top ag_top

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys


# TESTS
include dv/unit/unit.mk
include dv/tb/tb.mk
-include dv/model/model.mk

test: test-unit test-top

# PLANTED FAULTS (deliberate test bugs, dv/mutants/table.tsv), each run on a copy of the tree
# Each fault build takes two compile jobs, so JOBS / 2 faults run at once.
MUTANT_CI_UNITS := ag_lane ag_rxbuf ag_flit ag_wrr ag_credit ag_proto ag_regs
MUTANT_RUN := BUILD=$(BUILD) JOBS=$(JOBS) MUTANT_JOBS=$$(( ($(JOBS) + 1) / 2 )) bash dv/mutants/run.sh

mutants-ci:
	$(MUTANT_RUN) $(MUTANT_CI_UNITS)

mutants:
	$(MUTANT_RUN)

# SYNTHESIS (outside CI, needs OpenROAD-flow-scripts in FLOW_HOME)
SYN_CORES ?= 4
SYN_WORK := $(abspath $(BUILD))/syn
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
	NUM_CORES=$(SYN_CORES)

synth:
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=ag_timing
	python3 syn/report.py $(SYN_WORK)/reports/asap7/ag_top/base

clean:
	rm -rf $(BUILD)

# CI: the README's test command
ci: lint elab test mutants-ci
