# COVERAGE
# Every Verilator build of the tests counts lines, branches and cover points of the design, so make test-top,
# make test-unit and make coverage share one build and one set of runs. COVERAGE=0 builds without counters,
# and make coverage then fails for want of data.
COVERAGE ?= 1
COV_DIR := dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_DATA := $(TB_RESULTS:.result=.dat) $(patsubst %.result,%.dat,$(call unit_results,$(UNIT_TESTS)))

ifeq ($(COVERAGE),1)
TB_VFLAGS += --coverage-line --coverage-user $(COV_DIR)/coverage.vlt
UNIT_VFLAGS += --coverage-line --coverage-user $(COV_DIR)/coverage.vlt
$(TB_BIN) $(foreach bench,$(UNIT_BENCHES),$(UNIT_BUILD)/$(bench)/Vag_$(bench)_tb): $(COV_DIR)/coverage.vlt
endif

.PHONY: coverage

# The runs are those of make test-unit and make test-top. A run that fails leaves no data, which fails this
# target as well as its own.
coverage: $(call ci_order,$(foreach test,$(TB_TESTS),$(test)=$(call tb_result,$(test))) \
            $(foreach test,$(UNIT_TESTS),$(test)=$(call unit_result,$(test))))
	@mkdir -p $(COV_BUILD)
	python3 $(COV_DIR)/report.py --design $(RTL_F) --exclusions $(COV_DIR)/exclusions.tsv \
	  --points doc/verification.rst --merged $(COV_BUILD)/merged.dat --annotate $(COV_BUILD)/annotated $(COV_DATA)
