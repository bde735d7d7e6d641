# NETLIST TESTS (outside CI), on the netlist of the last make synth
NETLIST_BUILD := $(BUILD)/netlist
NETLIST := $(abspath $(BUILD))/syn/results/asap7/ag_top/base/1_2_yosys.v
NETLIST_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS := $(wildcard $(NETLIST_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(NETLIST_CELL_DIR)/empty.v
NETLIST_RAMS := $(wildcard dv/models/*.sv)

# one top-level test with stream and coherence traffic both ways, as NAME:SEED
NETLIST_TEST ?= lanes:11
NETLIST_X_CYCLES ?= 1000
NETLIST_TIMEOUT ?= 14400

.PHONY: netlist-sim netlist-x netlist-tb-build netlist-x-build

$(NETLIST):
	@echo "no netlist at $@: run make synth first"; exit 1

$(NETLIST_BUILD)/cells.ok:
	@mkdir -p $(@D)
	@[[ -n "$(FLOW_HOME)" && -f $(NETLIST_CELL_DIR)/empty.v ]] || \
	  { echo "no ASAP7 cell models in $(NETLIST_CELL_DIR): set FLOW_HOME"; exit 1; }
	@[[ $(words $(NETLIST_CELLS)) -ge 6 ]] || { echo "ASAP7 RVT cell models missing in $(NETLIST_CELL_DIR)"; exit 1; }
	@touch $@

# TOP-LEVEL TEST
# Both dies run the netlist, which keeps the unit hierarchy and port names of the RTL, so the testbench and
# its reference model are used unchanged. Only the package is read from the RTL.
NETLIST_TB_BIN := $(NETLIST_BUILD)/tb/Vag_tb_top
NETLIST_VFLAGS := $(filter-out -CFLAGS -O1,$(TB_VFLAGS)) -CFLAGS -O0 -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN

netlist-tb-build: $(NETLIST_TB_BIN)

$(NETLIST_TB_BIN): $(NETLIST) $(NETLIST_BUILD)/cells.ok $(TB_SRCS) $(TB_DEPS)
	mkdir -p $(@D)
	@start=$$(date +%s); \
	verilator $(NETLIST_VFLAGS) -Mdir $(@D)/obj -o ../Vag_tb_top $(TB_DIR)/tb.vlt rtl/ag_pkg.sv $(NETLIST) \
	  $(NETLIST_CELLS) $(TB_SRCS) $(TB_DIR)/ag_dpi.c $(TB_DIR)/ag_tb_det_check.c > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "netlist testbench built in $$(( $$(date +%s) - start )) s"

netlist-sim: $(NETLIST_TB_BIN)
	@name=$(word 1,$(subst :, ,$(NETLIST_TEST))); seed=$(word 2,$(subst :, ,$(NETLIST_TEST))); \
	log=$(NETLIST_BUILD)/tb/$$name.$$seed.log; start=$$(date +%s); \
	timeout $(NETLIST_TIMEOUT) $(NETLIST_TB_BIN) +test=$$name +seed=$$seed +verilator+seed+$$seed \
	  +verilator+rand+reset+2 > $$log 2>&1; status=$$?; \
	line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	echo "netlist $$name:$$seed ran in $$(( $$(date +%s) - start )) s"; \
	if [[ $$line == PASS* && $$status == 0 ]] && ! grep -q '^%Error' $$log; then \
	  echo "$$line"; \
	else \
	  echo "FAIL netlist $$name seed=$$seed exit=$$status $$line"; \
	  grep -m 5 -E '^ERROR|^%Error' $$log; exit 1; \
	fi

# RESET FROM X
# Icarus starts every net and flop unknown, so a control output that no reset reaches shows as X.
NETLIST_X_VVP := $(NETLIST_BUILD)/x/ag_netlist_x.vvp

netlist-x-build: $(NETLIST_X_VVP)

$(NETLIST_X_VVP): $(NETLIST) $(NETLIST_BUILD)/cells.ok dv/netlist/ag_netlist_x_tb.sv $(NETLIST_RAMS)
	mkdir -p $(@D)
	@start=$$(date +%s); \
	iverilog -g2012 -o $@ -s ag_netlist_x_tb dv/netlist/ag_netlist_x_tb.sv $(NETLIST) $(NETLIST_CELLS) \
	  $(NETLIST_RAMS) > $(@D)/build.log 2>&1 || { grep -v '^.*sorry: ifnone' $(@D)/build.log | tail -40; exit 1; }; \
	echo "netlist X bench built in $$(( $$(date +%s) - start )) s"

netlist-x: $(NETLIST_X_VVP)
	@log=$(NETLIST_BUILD)/x/run.log; start=$$(date +%s); \
	timeout $(NETLIST_TIMEOUT) vvp -n $(NETLIST_X_VVP) +cycles=$(NETLIST_X_CYCLES) > $$log 2>&1; status=$$?; \
	line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	echo "netlist X run took $$(( $$(date +%s) - start )) s"; \
	if [[ $$line == PASS* && $$status == 0 ]]; then \
	  echo "$$line"; \
	else \
	  echo "FAIL netlist_x exit=$$status $$line"; \
	  grep -m 20 '^ERROR' $$log; exit 1; \
	fi
