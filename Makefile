# Aragonite-D2D build, lint, elaboration and tests
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/ag_top.f
JOBS ?= $(shell nproc)

# Every target runs under one job server of JOBS slots unless make was given its own -j. A make started inside
# a recipe, a planted-fault run or Verilator's C++ build, finds the server in MAKEFLAGS and takes its slots
# from it.
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS) --output-sync=target
endif

# A failing step does not stop the others in CI, so one run reports every check.
ifneq ($(filter ci,$(MAKECMDGOALS)),)
MAKEFLAGS += -k
endif

.PHONY: ci all lint lint-verilator lint-slang elab test test-unit test-top coverage mutants mutants-ci model synth \
	pnr pnr-report pnr-chain clean ci-times drain-check formal FORCE

all: lint elab test

FORCE:

# COMPILER CACHE
# The Verilator builds share one cache, which lets a planted-fault copy take every object its fault leaves
# unchanged from the fault-free build. A copy passes the cache folder of the first build on its command line.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE := 8G
endif

# LONGEST FIRST
# Runs are given as KEY=FILE and ordered by the seconds recorded for KEY in .ci/times.tsv (make ci-times).
# Make starts ready targets in prerequisite order, so the long runs start first and the tail of a parallel run
# stays short. A run without a record goes first, because a new test is more often long than short.
CI_TIMES := .ci/times.tsv
ci_order = $(shell printf '%s\n' $(1) | awk -F= -v times=$(CI_TIMES) \
  'BEGIN { while ((getline line < times) > 0) { split(line, f, "\t"); if (f[2] ~ /^[0-9]/) seconds[f[1]] = f[2] } } \
   { print ($$1 in seconds ? seconds[$$1] : 1e9), $$2 }' | sort -s -k1,1gr | cut -d' ' -f2)

# PLANTED FAULT ROWS
# Rows are chosen by unit or id, all rows when none is given.
MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_OUT := $(BUILD)/mutants
MUTANT_CI_UNITS := ag_lane ag_rxbuf ag_flit ag_wrr ag_credit ag_proto ag_regs ag_replay ag_time ag_train ag_axi
MUTANT_SELECT ?=
mutant_rows = $(shell awk -F'\t' -v pick=" $(strip $(1)) " \
  'NR > 1 && (pick == "  " || index(pick, " " $$2 " ") || index(pick, " " $$1 " ")) { print $$1 }' $(MUTANT_TABLE))
MUTANT_CI_ROWS := $(call mutant_rows,$(MUTANT_CI_UNITS))
MUTANT_ROWS := $(call mutant_rows,$(MUTANT_SELECT))
MUTANT_TESTS := $(shell awk -F'\t' 'NR > 1 { print $$1 "=" $$7 }' $(MUTANT_TABLE))
MUTANT_TOP_TESTS := $(patsubst test-top:%,%,$(filter test-top:%,$(foreach row,$(MUTANT_TESTS),$(lastword $(subst =, ,$(row))))))
mutant_test = $(patsubst $(1)=%,%,$(filter $(1)=%,$(MUTANT_TESTS)))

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
include dv/formal/formal.mk
include dv/coverage/coverage.mk
-include dv/model/model.mk
include dv/netlist/netlist.mk

test: test-unit test-top

# PLANTED FAULTS (deliberate test bugs, dv/mutants/table.tsv), each run on a copy of the tree
# A row's fault runs once the tests its row names have passed on the fault-free build here, which also fills
# the compiler cache. All copies come from one snapshot of the tree.
base_results = $(if $(filter test-top:%,$(1)),$(call tb_result,$(patsubst test-top:%,%,$(1))),$(RESULTS_$(1)))
RESULTS_test-top = $(TB_RESULTS)
RESULTS_test-unit = $(call unit_results,$(UNIT_TESTS))
RESULTS_test = $(RESULTS_test-unit) $(RESULTS_test-top)
$(foreach bench,$(UNIT_BENCHES),$(eval RESULTS_test-unit-$(bench) = $$(call unit_results,$$(filter $(bench):%,$$(UNIT_TESTS)))))

$(MUTANT_OUT)/tree.tar: FORCE
	mkdir -p $(@D)
	tar -C . $(addprefix --exclude=./,$(sort build $(BUILD) .git)) -cf $@ .

# In CI every fault waits for the top-level testbench, so that its build, the start of the longest chain of
# steps, is not starved of compile slots by the unit-bench faults.
MUTANT_AFTER := $(if $(filter ci,$(MAKECMDGOALS)),$(TB_BIN))

define mutant_run
$(MUTANT_OUT)/$(1).result: $(MUTANT_OUT)/tree.tar $(call base_results,$(call mutant_test,$(1))) FORCE | $(MUTANT_AFTER)
	@BUILD=$(BUILD) bash dv/mutants/run.sh --one $(1) $(call base_results,$(call mutant_test,$(1)))
endef
$(foreach row,$(sort $(MUTANT_ROWS) $(MUTANT_CI_ROWS)),$(eval $(call mutant_run,$(row))))
mutant_order = $(call ci_order,$(foreach row,$(1),$(row)=$(MUTANT_OUT)/$(row).result))

mutants-ci: $(call mutant_order,$(MUTANT_CI_ROWS))
	@BUILD=$(BUILD) bash dv/mutants/run.sh --summary $(MUTANT_CI_ROWS)

mutants: $(call mutant_order,$(MUTANT_ROWS))
	@BUILD=$(BUILD) bash dv/mutants/run.sh --summary $(MUTANT_ROWS)

# A late launch of flagged stream beats planted in a copy must be caught by the drain assertion of
# ag_det_bound (outside CI)
DRAIN_TEST := det_min_x16:411

drain-check: $(call tb_result,$(DRAIN_TEST))
	@BUILD=$(BUILD) JOBS=$(JOBS) DRAIN_TEST=$(DRAIN_TEST) bash dv/mutants/drain_check.sh

# SYNTHESIS (outside CI, needs OpenROAD-flow-scripts in FLOW_HOME)
SYN_CORES ?= 4
SYN_WORK := $(abspath $(BUILD))/syn
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
	NUM_CORES=$(SYN_CORES)

synth:
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=ag_timing
	python3 syn/report.py $(SYN_WORK)/reports/asap7/ag_top/base

# LAYOUT (outside CI, needs OpenROAD-flow-scripts in FLOW_HOME)
# Every cut is laid out on its own from syn/pnr/config.mk and syn/pnr/constraint.sdc, one cut after another,
# because a 30,000-cell cut takes about 9 GB. A cut is a module of rtl/ag_top.f, or one at reduced size by its
# parameters (PNR_PARAMS_cut as NAME VALUE pairs, PNR_MODULE_cut naming the module). The list runs from the
# quickest cut to the largest, and every cut is below 40,000 cells.
PNR_CUTS := ag_rst_sync ag_det_bound ag_wrr ag_sideband ag_time ag_lane_rx ag_credit_tx ag_credit_rx \
	ag_flit_recv ag_msg_fifo ag_axi_track ag_train ag_regs ag_rxbuf ag_time_release ag_replay \
	ag_lane_destripe ag_coh_class ag_lane_tx ag_stream ag_flit_send ag_lane_deskew ag_flit_pack \
	ag_flit_extract ag_axi_sub_o16 ag_axi_mgr ag_arb
PNR_UNITS ?= $(PNR_CUTS)
PNR_CORES ?= 2
PNR_WORK ?= $(abspath $(BUILD))/pnr

# REDUCED CUTS
# ag_axi_sub tracks 16 transfers instead of 32. Its index fields and selection trees are shallower than the
# full unit's, so its setup slack is optimistic.
PNR_MODULE_ag_axi_sub_o16 := ag_axi_sub
PNR_PARAMS_ag_axi_sub_o16 := Outstanding 16

# PORT GROUPS
# PHY-facing ports, ports of the pick handshake as PATTERN:TIME (see the SDC) and truly asynchronous inputs.
PNR_PHY_ag_lane_rx := lane_i
PNR_PHY_ag_lane_tx := lane_tx_o
PNR_ASYNC_ag_rst_sync := rst_ni

# The handshake leaves ag_proto at PICK_1, ag_arb at PICK_2, and the ready leaves ag_flit at PICK_3 and ag_arb
# at PICK_4 (ps after the clock edge). Each unit is given an equal share of the cycle.
PNR_PICK_1 := 625
PNR_PICK_2 := 1250
PNR_PICK_3 := 1875
PNR_PICK_4 := 2500

# The kept-slot window closes a second loop in the same cycle. The flagged beat's kept pick leaves ag_arb at
# PICK_2 and the packer's free kept slots leave ag_flit_pack at KEPT_1. The window compare of ag_flit, which is
# in no cut, then has until KEPT_2 to reach ag_stream, whose registered ready takes the rest of the cycle. The
# assembled path is timed by make synth (kept_window).
PNR_KEPT_1 := 2400
PNR_KEPT_2 := 2700

# The cold-start and link-up flags of ag_arb come straight from flops of ag_train and reach the pick outputs
# within the cycle, so they arrive at the flop's clock-to-output and the wire rather than at the default share.
PNR_FLOP_IN := 300
PNR_CHAIN_ag_proto := tx_valid_o:$(PNR_PICK_1) tx_msg_o:$(PNR_PICK_1) tx_ready_i:$(PNR_PICK_4)
PNR_CHAIN_ag_stream := $(PNR_CHAIN_ag_proto) det_slot_i:$(PNR_KEPT_2)
PNR_CHAIN_ag_coh_class := queue_valid_o:$(PNR_PICK_1) queue_msg_o:$(PNR_PICK_1) queue_ready_i:$(PNR_PICK_4)
PNR_CHAIN_ag_axi_mgr := r_valid_o:$(PNR_PICK_1) r_msg_o:$(PNR_PICK_1) b_valid_o:$(PNR_PICK_1) \
	b_msg_o:$(PNR_PICK_1) r_ready_i:$(PNR_PICK_4) b_ready_i:$(PNR_PICK_4)
PNR_CHAIN_ag_axi_sub_o16 := aw_valid_o:$(PNR_PICK_1) aw_msg_o:$(PNR_PICK_1) w_valid_o:$(PNR_PICK_1) \
	w_msg_o:$(PNR_PICK_1) ar_valid_o:$(PNR_PICK_1) ar_msg_o:$(PNR_PICK_1) aw_ready_i:$(PNR_PICK_4) \
	w_ready_i:$(PNR_PICK_4) ar_ready_i:$(PNR_PICK_4)
PNR_CHAIN_ag_arb := tx_valid_i:$(PNR_PICK_1) tx_msg_i:$(PNR_PICK_1) pick_valid_o:$(PNR_PICK_2) \
	pick_msg_o:$(PNR_PICK_2) pick_kept_o:$(PNR_PICK_2) pick_ready_i:$(PNR_PICK_3) tx_ready_o:$(PNR_PICK_4) \
	cold_start_i:$(PNR_FLOP_IN) link_up_i:$(PNR_FLOP_IN)
PNR_CHAIN_ag_flit_pack := pick_valid_i:$(PNR_PICK_2) pick_msg_i:$(PNR_PICK_2) pick_kept_i:$(PNR_PICK_2) \
	pick_ready_o:$(PNR_PICK_3) next_free_o:$(PNR_KEPT_1)

pnr_flow = TMPDIR=/tmp MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	WORK_HOME=$(PNR_WORK)/$(1) NUM_CORES=$(PNR_CORES) PNR_CUT=$(1) PNR_UNIT=$(or $(PNR_MODULE_$(1)),$(1)) \
	PNR_PARAMS='$(PNR_PARAMS_$(1))' PNR_PHY_PORTS='$(PNR_PHY_$(1))' PNR_CHAIN_PORTS='$(PNR_CHAIN_$(1))' \
	PNR_ASYNC_PORTS='$(PNR_ASYNC_$(1))'

# A cut whose flow stops is marked, so that its reports from an earlier run are not read as this run's.
pnr:
	@$(foreach cut,$(PNR_UNITS),rm -f $(PNR_WORK)/$(cut)/failed; \
	  mkdir -p $(PNR_WORK)/$(cut); \
	  $(call pnr_flow,$(cut)) finish > $(PNR_WORK)/$(cut)/flow.log 2>&1 \
	    && $(call pnr_flow,$(cut)) run RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=ag_layout \
	      >> $(PNR_WORK)/$(cut)/flow.log 2>&1 \
	    || { echo "$(cut): flow stopped, see $(PNR_WORK)/$(cut)/flow.log"; touch $(PNR_WORK)/$(cut)/failed; };)
	python3 syn/pnr/report.py $(PNR_WORK) $(PNR_UNITS)

# Delay of each leg of the pick handshake through a unit, from the flow's synthesis of that unit alone.
pnr-chain:
	mkdir -p $(PNR_WORK)
	$(foreach cut,$(PNR_UNITS),$(call pnr_flow,$(cut)) WORK_HOME=$(PNR_WORK)/$(cut)-chain SYNTH_HIERARCHICAL=1 synth \
	    > $(PNR_WORK)/$(cut).chain.log 2>&1 \
	  && $(call pnr_flow,$(cut)) WORK_HOME=$(PNR_WORK)/$(cut)-chain SYNTH_HIERARCHICAL=1 run RUN_SCRIPT=$(CURDIR)/syn/pnr/chain.tcl \
	    RUN_LOG_NAME_STEM=ag_chain >> $(PNR_WORK)/$(cut).chain.log 2>&1 && grep '^LEG' $(PNR_WORK)/$(cut).chain.log;)

# Reads the reports of cuts already laid out, without running the flow. With PNR_STAGE=cts or grt, a run stopped
# after its clock tree or global routing is timed there first, and its line fails.
pnr-report:
	$(if $(PNR_STAGE),$(foreach cut,$(PNR_UNITS),$(call pnr_flow,$(cut)) run PNR_STAGE=$(PNR_STAGE) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=ag_layout >> $(PNR_WORK)/$(cut)/flow.log 2>&1;))
	python3 syn/pnr/report.py $(PNR_WORK) $(PNR_UNITS)

clean:
	rm -rf $(BUILD)

# CI: the README's test command
# Elaboration is the longest step that cannot be split, so it starts first. The test, fault and proof runs
# follow in one list, longest first, and the summaries print when their runs are done. Coverage merges the
# counts of the same test runs.
CI_RUNS := $(foreach test,$(TB_TESTS),$(test)=$(call tb_result,$(test))) \
           $(foreach test,$(UNIT_TESTS),$(test)=$(call unit_result,$(test))) \
           $(foreach row,$(MUTANT_CI_ROWS),$(row)=$(MUTANT_OUT)/$(row).result) \
           $(foreach proof,$(FORMAL_PROOFS),formal:$(proof)=$(call formal_result,$(proof)))

ci: elab lint $(call ci_order,$(CI_RUNS)) test-unit test-top mutants-ci coverage formal

ci-times:
	@{ echo "# seconds per run, written by make ci-times from the runs of the last make ci"; \
	  cat $(TB_BUILD)/*.time $(UNIT_BUILD)/*/*.time $(MUTANT_OUT)/*.time $(FORMAL_OUT)/*.time | sort; } > $(CI_TIMES)
