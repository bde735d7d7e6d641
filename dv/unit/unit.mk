# UNIT TESTBENCHES
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
UNIT_BUILD ?= $(BUILD)/unit
UNIT_SRC := $(wildcard rtl/*.sv rtl/*.svh dv/models/*.sv)
# The benches' C++ is compiled without optimization. Their tests run for seconds, and -O0 halves the compile
# time of the lane bench, which every planted fault of ag_lane rebuilds.
UNIT_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) -CFLAGS -O0 \
  -Irtl -y rtl -y dv/models rtl/ag_pkg.sv
UNIT_PLUSARGS := +verilator+rand+reset+2
UNIT_BENCHES := rxbuf lane replay release detbound flitrecv

# bench:test:seed
UNIT_RXBUF_TESTS := rxbuf:random:1 rxbuf:random:7 rxbuf:fill:2 rxbuf:stall:3 rxbuf:same_cycle:4 rxbuf:flush:5 \
  rxbuf:free_list:6 rxbuf:reset:8 rxbuf:overflow:9 rxbuf:lists:10
UNIT_LANE_TESTS := lane:pattern:11 lane:x16:12 lane:x8:13 lane:x4:14 lane:skew:15 lane:marker_err:16 lane:nak:17 \
  lane:relock:18 lane:reset:19 lane:marker_loss:20 lane:lock_restart:21 \
  lane:delay:22 lane:delay:23 lane:peer_stop:24 lane:peer_stop:25 lane:skew_wide:26 lane:vote:27 lane:vote:28 \
  lane:drain_interval:29
UNIT_REPLAY_TESTS := replay:nak:201 replay:stale:202 replay:timeout:203 replay:window:204 replay:wrap:205 \
  replay:receive:206 replay:outside:212 replay:nak_timer:207 replay:cold:208 replay:warm:209 replay:random:210 \
  replay:random:211 replay:timeout_header:213 replay:back_to_back:214 \
  replay:nak_after_down:215 replay:cold_ack:216 replay:linkup_restart:217
UNIT_RELEASE_TESTS := release:tight:401 release:tight:402 release:wait:403 release:burst:404 release:mix:405 \
  release:late:406 release:stall:407 release:reliable:408
UNIT_DETBOUND_TESTS := detbound:saturate:451
UNIT_FLITRECV_TESTS := flitrecv:good:501 flitrecv:bad_length:502 flitrecv:bad_control:503 flitrecv:mixed:504 \
  flitrecv:mixed:505 flitrecv:cold_start:506
UNIT_TESTS := $(UNIT_RXBUF_TESTS) $(UNIT_LANE_TESTS) $(UNIT_REPLAY_TESTS) $(UNIT_RELEASE_TESTS) $(UNIT_DETBOUND_TESTS) \
  $(UNIT_FLITRECV_TESTS)

.PHONY: test-unit $(addprefix test-unit-,$(UNIT_BENCHES))

# BENCH BUILDS
# Under a job server Verilator leaves out its own -j, so the C++ compiles take their slots from make.
$(foreach bench,$(UNIT_BENCHES),$(UNIT_BUILD)/$(bench)/Vag_$(bench)_tb): $(UNIT_BUILD)/%: $(UNIT_SRC)
	mkdir -p $(@D)
	verilator $(UNIT_VFLAGS) --Mdir $(@D) --top-module $(patsubst V%,%,$(@F)) -o $(@F) $(filter dv/unit/% dv/tb/%.c,$^) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(UNIT_BUILD)/rxbuf/Vag_rxbuf_tb: dv/unit/rxbuf/ag_rxbuf_tb.sv
$(UNIT_BUILD)/lane/Vag_lane_tb: dv/unit/lane/ag_lane_tb.sv
$(UNIT_BUILD)/replay/Vag_replay_tb: dv/unit/replay/ag_replay_tb.sv
$(UNIT_BUILD)/release/Vag_release_tb: dv/unit/release/ag_release_tb.sv
$(UNIT_BUILD)/detbound/Vag_detbound_tb: dv/unit/detbound/ag_detbound_tb.sv
# CRCs of the flits sent come from zlib
$(UNIT_BUILD)/flitrecv/Vag_flitrecv_tb: dv/unit/flitrecv/ag_flitrecv_tb.sv dv/tb/ag_dpi.c
$(UNIT_BUILD)/flitrecv/Vag_flitrecv_tb: UNIT_VFLAGS += -LDFLAGS -lz

# ONE RESULT FILE PER RUN
# bench:test:seed runs into BENCH/TEST-SEED.log, and the first line of TEST-SEED.result is its PASS or FAIL
# line. A run that ends without its own PASS line counts as failed, which covers a design assertion stopping
# the simulation. A run that ends normally writes its coverage counts to TEST-SEED.dat (make coverage).
unit_result = $(UNIT_BUILD)/$(word 1,$(subst :, ,$(1)))/$(word 2,$(subst :, ,$(1)))-$(word 3,$(subst :, ,$(1))).result
unit_results = $(foreach test,$(1),$(call unit_result,$(test)))

define unit_bench_runs
$(call unit_results,$(filter $(1):%,$(UNIT_TESTS))): $(UNIT_BUILD)/$(1)/%.result: $(UNIT_BUILD)/$(1)/Vag_$(1)_tb FORCE
	@stem=$$*; name=$$$${stem%-*}; seed=$$$${stem##*-}; log=$$(@:.result=.log); start=$$$$(date +%s%N); \
	rm -f $$(@:.result=.dat); \
	$$< +test=$$$$name +seed=$$$$seed +verilator+seed+$$$$seed $(UNIT_PLUSARGS) +verilator+coverage+file+$$(@:.result=.dat) \
	  > $$$$log 2>&1; status=$$$$?; \
	line=$$$$(grep -m 1 -E '^(PASS|FAIL) ' $$$$log); \
	if [[ $$$$status -eq 0 && $$$$line == PASS* ]] && ! grep -q '^%Error' $$$$log; then \
	  echo "$$$$line"; \
	else \
	  [[ $$$$line == FAIL* ]] || \
	    line="FAIL $(1)_$$$$name seed=$$$$seed exit=$$$$status: $$$$(grep -m 1 -E '%Error|ERROR' $$$$log)"; \
	  echo "$$$$line"; \
	fi > $$@; \
	printf '%s:%s:%s\t%d\n' $(1) $$$$name $$$$seed $$$$((($$$$(date +%s%N) - start) / 1000000000)) > $$(@:.result=.time)
endef
$(foreach bench,$(UNIT_BENCHES),$(eval $(call unit_bench_runs,$(bench))))

# SUMMARIES
define unit_summary
@pass=0; fail=0; \
for result in $(call unit_results,$(1)); do \
  line=$$(head -1 $$result); \
  echo "$$line"; \
  if [[ $$line == PASS* ]]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
done; \
echo "$$pass passed, $$fail failed"; \
test $$fail -eq 0
endef

test-unit-rxbuf: $(call unit_results,$(UNIT_RXBUF_TESTS))
	$(call unit_summary,$(UNIT_RXBUF_TESTS))

test-unit-lane: $(call unit_results,$(UNIT_LANE_TESTS))
	$(call unit_summary,$(UNIT_LANE_TESTS))

test-unit-replay: $(call unit_results,$(UNIT_REPLAY_TESTS))
	$(call unit_summary,$(UNIT_REPLAY_TESTS))

test-unit-release: $(call unit_results,$(UNIT_RELEASE_TESTS))
	$(call unit_summary,$(UNIT_RELEASE_TESTS))

test-unit-detbound: $(call unit_results,$(UNIT_DETBOUND_TESTS))
	$(call unit_summary,$(UNIT_DETBOUND_TESTS))

test-unit-flitrecv: $(call unit_results,$(UNIT_FLITRECV_TESTS))
	$(call unit_summary,$(UNIT_FLITRECV_TESTS))

test-unit: $(call ci_order,$(foreach test,$(UNIT_TESTS),$(test)=$(call unit_result,$(test))))
	$(call unit_summary,$(UNIT_TESTS))
