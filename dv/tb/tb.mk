TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb
TB_BIN := $(TB_BUILD)/Vag_tb_top

TB_SRCS := $(TB_DIR)/ag_tb_pkg.sv \
           $(TB_DIR)/ag_tb_phy.sv \
           $(TB_DIR)/ag_tb_mon.sv \
           $(TB_DIR)/ag_tb_apb.sv \
           $(TB_DIR)/ag_tb_stream_src.sv \
           $(TB_DIR)/ag_tb_stream_sink.sv \
           $(TB_DIR)/ag_tb_coh_src.sv \
           $(TB_DIR)/ag_tb_coh_sink.sv \
           $(TB_DIR)/ag_tb_axi_mgr.sv \
           $(TB_DIR)/ag_tb_axi_mem.sv \
           $(TB_DIR)/ag_tb_det_check.sv \
           $(TB_DIR)/ag_tb_time.sv \
           $(TB_DIR)/ag_tb_top.sv
TB_DEPS := $(TB_SRCS) $(TB_DIR)/ag_tb_tests.svh $(TB_DIR)/ag_tb_axi_model.svh $(wildcard $(TB_DIR)/tests/*.svh) $(TB_DIR)/tb.vlt $(TB_DIR)/ag_dpi.c $(TB_DIR)/ag_tb_det_check.c $(RTL_F) $(shell grep -v '^+' $(RTL_F)) \
           $(wildcard rtl/*.svh rtl/lint.vlt dv/models/*.sv)

# test name and fixed seed, one line per test or group
# link and lanes
TB_TESTS := link_x16:1 link_x8:2 link_x4:3
TB_TESTS += lanes:11 lanes:12 lanes:13 lanes:14 lanes:15 lanes:16
TB_TESTS += pattern_error:21

# message rate and goodput
TB_TESTS += msgmax_x16:31 msgmax_x8:32 msgmax_x4:33
TB_TESTS += rate_x16:41 rate_x8:42 rate_x4:43
TB_TESTS += goodput_x16:51
TB_TESTS += coh_stall:101

# resets, retrain and sideband loss
TB_TESTS += reset_a:61 reset_b:62
TB_TESTS += retrain:71
TB_TESTS += sideband_loss:81
TB_TESTS += linkup_loss:91
TB_TESTS += replay_ber_x16:141 replay_ber_x4:142 replay_axi:143

# counters and registers
TB_TESTS += marker_count:111

# training
TB_TESTS += align_wait:131
TB_TESTS += lanes_edge:135 pattern_window:136 locked_ping:137
TB_TESTS += lanes_oneway:138

# replay
TB_TESTS += replay_goodput:301
TB_TESTS += replay_start_x16_short:311 replay_start_x16_long:312 replay_start_x8_short:313
TB_TESTS += replay_start_x8_long:314 replay_start_x4_short:315 replay_start_x4_long:316
TB_TESTS += replay_hold_x16_short:331 replay_hold_x16_long:332 replay_hold_x8_short:333
TB_TESTS += replay_hold_x8_long:334 replay_hold_x4_short:335 replay_hold_x4_long:336
TB_TESTS += replay_wrap:321 replay_lane_kill:322 replay_credit:323 replay_retrain:324 replay_widen:325
TB_TESTS += replay_idle:326 replay_window:327
TB_TESTS += linkup_restart_x16:341 linkup_restart_x8:342

# AXI bridge
TB_TESTS += axi_random:111 axi_random:112
TB_TESTS += axi_isolation:121
TB_TESTS += axi_retrain:131 axi_peer_reset:132 axi_s1:133 axi_s1:233
TB_TESTS += axi_credit:141
TB_TESTS += axi_goodput:151
TB_TESTS += axi_reset_a:161 axi_reset_b:162
TB_TESTS += axi_link_down:163 axi_resp_drop:164
TB_TESTS += regs:171 regs_saturate:172
TB_TESTS += axi_w_stall:181 axi_w_stall_x4:182
TB_TESTS += reset_overtake_a:191 reset_overtake_a:192 reset_overtake_a:193
TB_TESTS += reset_overtake_b:194 reset_overtake_b:195 reset_overtake_b:196

# receive buffer
TB_TESTS += coh_data_mix:111
TB_TESTS += stream_stall:121
TB_TESTS += coh_stall_x4:102 stream_stall_x4:122

# deterministic latency
TB_TESTS += det_x16:401 det_x8:402 det_x4:403
TB_TESTS += det_min_x16:411 det_min_x8:412 det_min_x4:413 det_min_low_x16:414
TB_TESTS += det_change:421
TB_TESTS += det_retrain_x16:431 det_retrain_x4:432
TB_TESTS += det_widen_x8:441 det_widen_x4:442

# time sync
TB_TESTS += time_sync:401
TB_TESTS += time_retrain:411 time_asym:412 time_sync_crc:413 time_marker:414
TB_TESTS += time_die_reset:415 time_lost_beat:416 time_ctrl_sync:417

# deterministic sending side
TB_TESTS += det_send_x16:501 det_send_x8:502 det_send_x4:503 det_send_share1:504

# register writes under a deterministic stream
TB_TESTS += det_writes_x16:521 det_writes_x4:522

# nak words among flagged launches at the trained minimum
TB_TESTS += det_nak_x16:531 det_nak_x8:532 det_nak_x4:533

# lane delay, equal both ways
TB_TESTS += lane_delay_x16:601 lane_delay_x16:602 lane_delay_x8:603 lane_delay_x8:604 lane_delay_x4:605 lane_delay_x4:606

# error counters after retrains and resets, and against the flits the PHY model corrupts
TB_TESTS += counts_clean:701 counts_crc:702

# nak words with wrong lanes, and AM_INTERVAL lowered while both dies are disabled
TB_TESTS += nak_lanes_x16:741 nak_lanes_x8:742 nak_lanes_x4:743
TB_TESTS += marker_drain:751 marker_drain_wires:752 marker_drain_late:753

# retrain on marker errors and on the replay limit, and the arbiter's shares at unequal weights
TB_TESTS += marker_retrain:711 replay_limit:712 wrr_share:713

# shares of one- and five-slot classes, the counts of credit link messages under deterministic streams, and
# the header returns with every port busy
TB_TESTS += wrr_mixed:721 link_credit_x16:722 link_credit_x4:723 link_credit_x4_reset:724
TB_TESTS += hdr_credit_x16:725

# credit mirror registers
TB_TESTS += regs_mirror:173

# die resets on further seeds, reset_b:6209 with the survivor's unacknowledged flits across the sequence wrap
TB_TESTS += reset_a:6101 reset_b:6209

# directed tests for cover points
TB_TESTS += mailbox_training:801 bubble_stop:802 bad_form:803 link_back:804 link_back:1804 link_back:3804 flit_restart:805

# cold flag after failed trainings in a row, COLD_AFTER of 3, 0 and 2
TB_TESTS += cold_after:806

# Tests that fail on the design as it stands. They run every time, print KNOWN-FAIL and do not fail the
# target. The README's known-issues list gives the reason for each.
TB_KNOWN_FAIL := det_widen_x4:442

# Every generated C++ file is compiled on its own, so that a planted-fault copy takes from the compiler cache
# every file its fault leaves unchanged. Grouping the files saves little once the cache is warm.
TB_GROUPS ?= 0

# Testbench lint waivers are in tb.vlt, each with its reason
TB_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
             --timescale 1ns/1ps --top-module ag_tb_top -I$(TB_DIR) -Irtl -y dv/models \
             --output-split 4000 --output-split-cfuncs 4000 \
             -CFLAGS -O1 -LDFLAGS -lz --build-jobs $(JOBS) --output-groups $(TB_GROUPS)

# wall-clock seconds per test run
TB_TIMEOUT ?= 1800

# ONE RESULT FILE PER RUN
# The first line of NAME.SEED.result is the PASS or FAIL line, and error lines of the log follow a failure.
tb_result = $(TB_BUILD)/$(subst :,.,$(1)).result
TB_RESULTS := $(foreach test,$(TB_TESTS),$(call tb_result,$(test)))
TB_RUNS := $(sort $(TB_RESULTS) $(foreach test,$(MUTANT_TOP_TESTS),$(call tb_result,$(test))))

.PHONY: test-top tb-build tb-lint

tb-build: $(TB_BIN)

tb-lint:
	verilator --lint-only -Wall --timing --timescale 1ns/1ps --top-module ag_tb_top -I$(TB_DIR) -Irtl -y dv/models \
	  $(wildcard rtl/lint.vlt) $(TB_DIR)/tb.vlt -f $(RTL_F) $(TB_SRCS)
	slang --timescale 1ns/1ps --top ag_tb_top -I$(TB_DIR) -Irtl -y dv/models -f $(RTL_F) $(TB_SRCS)

# Under a job server Verilator leaves out its own -j, so the C++ compiles take their slots from make.
$(TB_BIN): $(TB_DEPS)
	mkdir -p $(TB_BUILD)
	verilator $(TB_VFLAGS) -Mdir $(TB_BUILD)/obj -o ../Vag_tb_top $(wildcard rtl/lint.vlt) $(TB_DIR)/tb.vlt -f $(RTL_F) $(TB_SRCS) $(TB_DIR)/ag_dpi.c $(TB_DIR)/ag_tb_det_check.c \
	  > $(TB_BUILD)/build.log 2>&1 || (tail -40 $(TB_BUILD)/build.log; exit 1)

# A run counts as passed only with its own PASS line, exit status 0 and no simulator error, so a design
# assertion that stops the simulation fails the test. The timeout catches a run that stops advancing time,
# which the watchdog inside cannot see. The run's seconds go to a .time file for the order of the next runs.
# A run that ends normally writes its coverage counts to NAME.SEED.dat (make coverage).
$(TB_RUNS): $(TB_BUILD)/%.result: $(TB_BIN) FORCE
	@stem=$*; name=$${stem%.*}; seed=$${stem##*.}; log=$(TB_BUILD)/$$stem.log; start=$$(date +%s%N); \
	rm -f $(@:.result=.dat); \
	timeout $(TB_TIMEOUT) $(TB_BIN) +test=$$name +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(@:.result=.dat) > $$log 2>&1; status=$$?; \
	line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	if [[ $$line == PASS* && $$status == 0 ]] && ! grep -q '^%Error' $$log; then \
	  echo "$$line"; \
	else \
	  [[ $$line == FAIL* ]] || line="FAIL $$name seed=$$seed exit=$$status: $$(grep -m 1 -E '%Error|ERROR' $$log)"; \
	  echo "$$line"; \
	  grep -m 3 -E '^ERROR|^%Error' $$log | sed 's/^/    /'; \
	fi > $@; \
	printf '%s:%s\t%d\n' $$name $$seed $$((($$(date +%s%N) - start) / 1000000000)) > $(@:.result=.time)

# SUMMARY
test-top: $(call ci_order,$(foreach test,$(TB_TESTS),$(test)=$(call tb_result,$(test))))
	@pass=0; fail=0; known=0; \
	for entry in $(TB_TESTS); do \
	  result=$(TB_BUILD)/$${entry/:/.}.result; \
	  line=$$(head -1 $$result); \
	  if [[ $$line == PASS* ]]; then \
	    echo "$$line"; pass=$$((pass + 1)); \
	  else \
	    if [[ " $(TB_KNOWN_FAIL) " == *" $$entry "* ]]; then \
	      echo "KNOWN-$$line"; known=$$((known + 1)); \
	    else \
	      echo "$$line"; fail=$$((fail + 1)); \
	    fi; \
	    tail -n +2 $$result; \
	  fi; \
	done; \
	echo "$$known known failures (README, known issues)"; \
	echo "$$pass passed, $$fail failed"; \
	[[ $$fail -eq 0 ]]
