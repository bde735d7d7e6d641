# UNIT TESTBENCHES
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
UNIT_BUILD ?= $(BUILD)/unit
UNIT_SRC := $(wildcard rtl/*.sv rtl/*.svh dv/models/*.sv)
UNIT_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) \
  -Irtl -y rtl -y dv/models rtl/ag_pkg.sv
UNIT_PLUSARGS := +verilator+rand+reset+2

# bench:test:seed
UNIT_RXBUF_TESTS := rxbuf:random:1 rxbuf:random:7 rxbuf:fill:2 rxbuf:stall:3 rxbuf:same_cycle:4 rxbuf:flush:5 \
  rxbuf:free_list:6 rxbuf:reset:8 rxbuf:overflow:9 rxbuf:lists:10
UNIT_LANE_TESTS := lane:pattern:11 lane:x16:12 lane:x8:13 lane:x4:14 lane:skew:15 lane:marker_err:16 lane:nak:17 \
  lane:relock:18 lane:reset:19 lane:marker_loss:20 lane:lock_restart:21 \
  lane:delay:22 lane:delay:23
UNIT_REPLAY_TESTS := replay:nak:201 replay:stale:202 replay:timeout:203 replay:window:204 replay:wrap:205 \
  replay:receive:206 replay:outside:212 replay:nak_timer:207 replay:cold:208 replay:warm:209 replay:random:210 \
  replay:random:211
UNIT_RELEASE_TESTS := release:tight:401 release:tight:402 release:wait:403 release:burst:404 release:mix:405 \
  release:late:406 release:stall:407 release:reliable:408

.PHONY: test-unit test-unit-rxbuf test-unit-lane test-unit-replay test-unit-release

$(UNIT_BUILD)/rxbuf/Vag_rxbuf_tb: dv/unit/rxbuf/ag_rxbuf_tb.sv $(UNIT_SRC)
	mkdir -p $(UNIT_BUILD)/rxbuf
	verilator $(UNIT_VFLAGS) --Mdir $(UNIT_BUILD)/rxbuf --top-module ag_rxbuf_tb -o Vag_rxbuf_tb $<

$(UNIT_BUILD)/lane/Vag_lane_tb: dv/unit/lane/ag_lane_tb.sv $(UNIT_SRC)
	mkdir -p $(UNIT_BUILD)/lane
	verilator $(UNIT_VFLAGS) --Mdir $(UNIT_BUILD)/lane --top-module ag_lane_tb -o Vag_lane_tb $<

$(UNIT_BUILD)/replay/Vag_replay_tb: dv/unit/replay/ag_replay_tb.sv $(UNIT_SRC)
	mkdir -p $(UNIT_BUILD)/replay
	verilator $(UNIT_VFLAGS) --Mdir $(UNIT_BUILD)/replay --top-module ag_replay_tb -o Vag_replay_tb $<

$(UNIT_BUILD)/release/Vag_release_tb: dv/unit/release/ag_release_tb.sv $(UNIT_SRC)
	mkdir -p $(UNIT_BUILD)/release
	verilator $(UNIT_VFLAGS) --Mdir $(UNIT_BUILD)/release --top-module ag_release_tb -o Vag_release_tb $<

# A run that ends without its own PASS line counts as failed, which covers a design assertion stopping the
# simulation.
define unit_run
@pass=0; fail=0; \
for item in $(1); do \
  bench=$${item%%:*}; rest=$${item#*:}; name=$${rest%%:*}; seed=$${rest##*:}; \
  log=$(UNIT_BUILD)/$$bench/$$name-$$seed.log; \
  $(UNIT_BUILD)/$$bench/Vag_$${bench}_tb +test=$$name +seed=$$seed +verilator+seed+$$seed $(UNIT_PLUSARGS) \
    >$$log 2>&1; status=$$?; \
  line=$$(grep -m 1 -E '^(PASS|FAIL) ' $$log); \
  if [[ $$status -eq 0 && $$line == PASS* ]] && ! grep -q '^%Error' $$log; then \
    echo "$$line"; pass=$$((pass + 1)); \
  else \
    [[ $$line == FAIL* ]] || \
      line="FAIL $${bench}_$$name seed=$$seed exit=$$status: $$(grep -m 1 -E '%Error|ERROR' $$log)"; \
    echo "$$line"; fail=$$((fail + 1)); \
  fi; \
done; \
echo "$$pass passed, $$fail failed"; \
test $$fail -eq 0
endef

test-unit-rxbuf: $(UNIT_BUILD)/rxbuf/Vag_rxbuf_tb
	$(call unit_run,$(UNIT_RXBUF_TESTS))

test-unit-lane: $(UNIT_BUILD)/lane/Vag_lane_tb
	$(call unit_run,$(UNIT_LANE_TESTS))

test-unit-replay: $(UNIT_BUILD)/replay/Vag_replay_tb
	$(call unit_run,$(UNIT_REPLAY_TESTS))

test-unit-release: $(UNIT_BUILD)/release/Vag_release_tb
	$(call unit_run,$(UNIT_RELEASE_TESTS))

test-unit: $(UNIT_BUILD)/rxbuf/Vag_rxbuf_tb $(UNIT_BUILD)/lane/Vag_lane_tb $(UNIT_BUILD)/replay/Vag_replay_tb \
  $(UNIT_BUILD)/release/Vag_release_tb
	$(call unit_run,$(UNIT_RXBUF_TESTS) $(UNIT_LANE_TESTS) $(UNIT_REPLAY_TESTS) $(UNIT_RELEASE_TESTS))
