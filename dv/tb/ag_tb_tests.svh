// REGISTER FIELDS
localparam int unsigned CtrlLinkEn = 0;
localparam int unsigned CtrlRetrain = 1;
localparam int unsigned CtrlMaxWidthLsb = 2;
localparam int unsigned CtrlDetMode = 4;
localparam int unsigned CtrlTimeMaster = 5;
localparam int unsigned CtrlSync = 6;
localparam logic [31:0] CtrlEnables = 32'h0000_0700;  // AXI, stream and coherence enables
localparam logic [31:0] CtrlReset = 32'h0000_0709;
localparam int unsigned StatusStateLsb = 0;
localparam int unsigned StatusWidthLsb = 4;
localparam int unsigned StatusReversed = 8;
localparam int unsigned StatusSynced = 12;
localparam int unsigned StatusDetOpen = 13;
localparam int unsigned ErrDetRefused = 7;
localparam int unsigned ErrDetMin = 8;
localparam int unsigned AmIntervalDefault = 4096;

// TEST STATE
bit verbose;
bit keep_going;
bit poll_en;
bit poll_hold[NumDies];
bit poll_reading[NumDies];                    // a status read has passed its hold check
logic [31:0] status_value[NumDies];
bit status_fresh[NumDies];
int unsigned ups_seen[NumDies];
bit was_up[NumDies];
logic [31:0] rtt[NumDies];
int unsigned wire_delay;
int unsigned dead_count;
bit reversed;
logic [NumLanes-1:0] dead_mask;
bit irq_on_link_up;
string figures;
bit test_done;
longint unsigned linkup_cycles;

// Every test and helper is a method of this class. Verilator inlines module-level tasks at each call site,
// which put all tests into one coroutine of several megabytes, while class methods stay separate C++
// functions.
class ag_tb_tests;

  // REGISTER FIELDS
  function automatic link_state_e status_state(input logic [3:0] field);
    return link_state_e'(field);
  endfunction

  function automatic int unsigned status_width(input logic [1:0] field);
    return width_lanes(width_e'(field));
  endfunction

  function automatic logic [31:0] ctrl_value(input bit link_en, input width_e max_width, input bit retrain);
    logic [31:0] value;
    value = CtrlEnables;
    value[CtrlLinkEn] = link_en;
    value[CtrlMaxWidthLsb+:2] = max_width;
    value[CtrlRetrain] = retrain;
    return value;
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(input int unsigned die, input logic [11:0] addr, input logic [31:0] data);
    if (die == DieA) g_die[0].u_apb.write(addr, data);
    else g_die[1].u_apb.write(addr, data);
  endtask

  task automatic reg_read(input int unsigned die, input logic [11:0] addr, output logic [31:0] data);
    if (die == DieA) g_die[0].u_apb.read(addr, data);
    else g_die[1].u_apb.read(addr, data);
  endtask

  task automatic reg_access(input int unsigned die, input logic write, input logic [11:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output int unsigned waits);
    logic slverr;
    if (die == DieA) g_die[0].u_apb.access(write, addr, wdata, rdata, slverr, waits);
    else g_die[1].u_apb.access(write, addr, wdata, rdata, slverr, waits);
    if (slverr) tb_error($sformatf("APB %s: PSLVERR at address %03h", die_name(die), addr));
  endtask

  function automatic bit apb_busy(input int unsigned die);
    return (die == DieA) ? g_die[0].u_apb.busy : g_die[1].u_apb.busy;
  endfunction

  function automatic string die_name(input int unsigned die);
    return (die == DieA) ? "A" : "B";
  endfunction

  // STATUS POLLING
  task automatic status_poller();
    logic [31:0] value;
    forever begin
      for (int unsigned die = 0; die < NumDies; die++) begin
        if (poll_en && !poll_hold[die] && rst_n[die]) begin
          poll_reading[die] = 1;
          reg_read(die, RegStatus, value);
          poll_reading[die] = 0;
          if (!poll_hold[die] && rst_n[die]) begin
            if (verbose && value[7:0] != status_value[die][7:0])
              $display("cycle %0d: die %s status %08h state %0d", cycle, die_name(die), value, status_state(value[StatusStateLsb+:4]));
            status_value[die] = value;
            status_fresh[die] = 1;
            if (status_state(value[StatusStateLsb+:4]) != LS_UP) begin
              model.link_down_seen(die, cycle);
              was_up[die] = 0;
            end else if (!was_up[die]) begin
              was_up[die] = 1;
              ups_seen[die]++;
            end
          end
        end
      end
      repeat (4) @(posedge clk);
    end
  endtask

  function automatic bit link_up(input int unsigned die);
    return rst_n[die] && status_fresh[die] && status_state(status_value[die][StatusStateLsb+:4]) == LS_UP;
  endfunction

  task automatic wait_link_up(input longint unsigned limit, output longint unsigned took);
    longint unsigned start;
    start = cycle;
    for (int d = 0; d < NumDies; d++) status_fresh[d] = 0;
    while (!(link_up(DieA) && link_up(DieB)) && cycle - start < limit) @(posedge clk);
    took = cycle - start;
    if (!(link_up(DieA) && link_up(DieB)))
      tb_error($sformatf("link not up after %0d cycles (state A %0d, B %0d)", limit,
                         status_state(status_value[DieA][StatusStateLsb+:4]), status_state(status_value[DieB][StatusStateLsb+:4])));
  endtask

  task automatic wait_link_down(input int unsigned die, input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    status_fresh[die] = 0;
    while ((!status_fresh[die] || link_up(die)) && cycle - start < limit) @(posedge clk);
    if (link_up(die)) tb_error($sformatf("die %s link still up %0d cycles after the event", die_name(die), limit));
  endtask

  // RESETS
  task automatic reset_both(input int unsigned cycles);
    for (int d = 0; d < NumDies; d++) rst_n[d] = 1'b0;
    repeat (cycles) @(posedge clk);
    for (int d = 0; d < NumDies; d++) begin
      rst_n[d] <= 1'b1;
      reset_release[d] = cycle + 1;
    end
    fork
      first_access_check(DieA);
      first_access_check(DieB);
    join
  endtask

  // An access started with the release of rst_ni waits out the synchronizer: PREADY is low at the first three
  // rising edges and the transfer completes at the fourth with reset values.
  task automatic first_access_check(input int unsigned die);
    logic [31:0] value;
    int unsigned waits;
    reg_access(die, 1'b0, RegCtrl, 32'h0, value, waits);
    if (value !== CtrlReset || waits != 2)
      tb_error($sformatf("die %s: first read after reset gives control %08h after %0d wait states, expected %08h after 2",
                         die_name(die), value, waits, CtrlReset));
    reg_access(die, 1'b0, RegId, 32'h0, value, waits);
    if (value !== IdValue || waits != 0)
      tb_error($sformatf("die %s: identity reads %08h after %0d wait states, expected %08h at once", die_name(die),
                         value, waits, IdValue));
  endtask

  task automatic reset_die(input int unsigned die, input int unsigned cycles);
    // A status read that passed its hold check in this time step has not yet claimed the bus, and it must not
    // run into the reset, where it would delay the first access after the release.
    poll_hold[die] = 1;
    while (apb_busy(die) || poll_reading[die]) @(posedge clk);
    @(posedge clk);
    rst_n[die] <= 1'b0;
    @(negedge clk);
    model.die_reset(die, cycle);
    status_fresh[die] = 0;
    was_up[die] = 0;
    repeat (cycles) @(posedge clk);
    rst_n[die] <= 1'b1;
    reset_release[die] = cycle + 1;
    first_access_check(die);
    poll_hold[die] = 0;
  endtask

  // PHY DRAWS
  task automatic draw_phy(input bit allow_reverse, input int unsigned dead_lanes, input bit random_dead);
    int unsigned lane;
    wire_delay = 2 + $urandom % 39;
    reversed = allow_reverse ? 1'($urandom) : 1'b0;
    dead_count = random_dead ? $urandom % (dead_lanes + 1) : dead_lanes;
    dead_mask = '0;
    while ($countones(dead_mask) < dead_count) begin
      lane = $urandom % NumLanes;
      dead_mask[lane] = 1'b1;
    end
    for (int d = 0; d < NumDirs; d++) begin
      u_phy.wire_delay[d] = wire_delay;
      u_phy.reverse[d] = reversed;
      u_phy.sb_delay[d] = 8 + $urandom % 33;
      for (int p = 0; p < NumLanes; p++) begin
        u_phy.skew[d][p] = $urandom % 97;
        u_phy.dead[d][p] = dead_mask[p];
      end
    end
  endtask

  function automatic string phy_figures();
    int unsigned max_skew;
    max_skew = 0;
    for (int p = 0; p < NumLanes; p++) if (u_phy.skew[0][p] > max_skew) max_skew = u_phy.skew[0][p];
    return $sformatf("delay=%0d max_skew=%0dUI reversed=%0b dead=%05h%s", wire_delay + 1, max_skew, reversed, dead_mask,
                     (rtt[0] == '0) ? "" : $sformatf(" rtt=%0d one_way=%0d", rtt[0][15:0], rtt[0][31:16]));
  endfunction

  // expected width and lanes from the dead lanes and the maximum widths
  function automatic int unsigned expected_width(input int unsigned max_lanes);
    int unsigned good;
    good = NumLanes - $countones(dead_mask);
    if (good >= 16 && max_lanes >= 16) return 16;
    if (good >= 8 && max_lanes >= 8) return 8;
    if (good >= 4) return 4;
    return 0;
  endfunction

  function automatic logic [NumLanes-1:0] expected_lanes(input int unsigned width);
    logic [NumLanes-1:0] lanes;
    int unsigned taken;
    lanes = '0;
    taken = 0;
    for (int p = 0; p < NumLanes; p++)
      if (!dead_mask[p] && taken < width) begin
        lanes[p] = 1'b1;
        taken++;
      end
    return lanes;
  endfunction

  // width and lane map against the dead lanes, from the status registers and the wire
  task automatic check_link_shape(input int unsigned max_lanes);
    int unsigned width;
    logic [NumLanes-1:0] lanes;
    logic [NumLanes-1:0] rx_lanes;  // receiver numbering
    logic [31:0] value;
    int lane_rtt;
    width = expected_width(max_lanes);
    lanes = expected_lanes(width);
    for (int p = 0; p < NumLanes; p++) rx_lanes[p] = reversed ? lanes[NumLanes-1-p] : lanes[p];
    for (int d = 0; d < NumDies; d++) begin
      reg_read(d, RegStatus, value);
      if (status_width(value[StatusWidthLsb+:2]) != width)
        tb_error($sformatf("die %s: status width x%0d, expected x%0d", die_name(d), status_width(value[StatusWidthLsb+:2]), width));
      if (value[StatusReversed] !== reversed)
        tb_error($sformatf("die %s: status reversed %0b, expected %0b", die_name(d), value[StatusReversed],
                           reversed));
      reg_read(d, RegLaneTx, value);
      if (value[NumLanes-1:0] !== lanes)
        tb_error($sformatf("die %s: transmit lanes %05h, expected %05h", die_name(d), value[NumLanes-1:0], lanes));
      reg_read(d, RegLaneRx, value);
      if (value[NumLanes-1:0] !== rx_lanes)
        tb_error($sformatf("die %s: receive lanes %05h, expected %05h", die_name(d), value[NumLanes-1:0],
                           rx_lanes));
    end
    // flit round trip is the lane round trip plus two flit times and CRC checks, D is half the lane round trip
    for (int d = 0; d < NumDies; d++) begin
      reg_read(d, RegRtt, value);
      rtt[d] = value;
      lane_rtt = int'(value[15:0]) - 2 * (64 / int'(width) + 2);
      if (lane_rtt / 2 != int'(value[31:16]) || int'(value[31:16]) < int'(wire_delay) + 1)
        tb_error($sformatf("die %s: round trip %0d and one-way delay %0d do not fit x%0d and a wire delay of %0d",
                           die_name(d), value[15:0], value[31:16], width, wire_delay + 1));
    end
    repeat (2 * AmIntervalDefault) begin
      if (u_mon_ab.mode == 3 && u_mon_ba.mode == 3) break;
      @(posedge clk);
    end
    if (u_mon_ab.session_width != width || u_mon_ab.session_lanes != lanes)
      tb_error($sformatf("wire A>B: x%0d on lanes %05h, expected x%0d on %05h", u_mon_ab.session_width,
                         u_mon_ab.session_lanes, width, lanes));
    if (u_mon_ba.session_width != width || u_mon_ba.session_lanes != lanes)
      tb_error($sformatf("wire B>A: x%0d on lanes %05h, expected x%0d on %05h", u_mon_ba.session_width,
                         u_mon_ba.session_lanes, width, lanes));
  endtask


  // TRAFFIC
  task automatic traffic(input bit stream, input bit coh, input int unsigned valid_pct,
                         input int unsigned ready_pct, input int unsigned data_pct, input bit full_keep);
    g_die[0].u_stream_src.enable = stream;
    g_die[1].u_stream_src.enable = stream;
    g_die[0].u_stream_src.valid_pct = valid_pct;
    g_die[1].u_stream_src.valid_pct = valid_pct;
    g_die[0].u_stream_src.full_keep = full_keep;
    g_die[1].u_stream_src.full_keep = full_keep;
    g_die[0].u_stream_sink.ready_pct = ready_pct;
    g_die[1].u_stream_sink.ready_pct = ready_pct;
    g_die[0].g_coh[0].u_src.enable = coh;
    g_die[0].g_coh[1].u_src.enable = coh;
    g_die[0].g_coh[2].u_src.enable = coh;
    g_die[1].g_coh[0].u_src.enable = coh;
    g_die[1].g_coh[1].u_src.enable = coh;
    g_die[1].g_coh[2].u_src.enable = coh;
    g_die[0].g_coh[0].u_src.valid_pct = valid_pct;
    g_die[0].g_coh[1].u_src.valid_pct = valid_pct;
    g_die[0].g_coh[2].u_src.valid_pct = valid_pct;
    g_die[1].g_coh[0].u_src.valid_pct = valid_pct;
    g_die[1].g_coh[1].u_src.valid_pct = valid_pct;
    g_die[1].g_coh[2].u_src.valid_pct = valid_pct;
    g_die[0].g_coh[0].u_src.data_pct = data_pct;
    g_die[0].g_coh[1].u_src.data_pct = data_pct;
    g_die[0].g_coh[2].u_src.data_pct = data_pct;
    g_die[1].g_coh[0].u_src.data_pct = data_pct;
    g_die[1].g_coh[1].u_src.data_pct = data_pct;
    g_die[1].g_coh[2].u_src.data_pct = data_pct;
    g_die[0].g_coh[0].u_sink.ready_pct = ready_pct;
    g_die[0].g_coh[1].u_sink.ready_pct = ready_pct;
    g_die[0].g_coh[2].u_sink.ready_pct = ready_pct;
    g_die[1].g_coh[0].u_sink.ready_pct = ready_pct;
    g_die[1].g_coh[1].u_sink.ready_pct = ready_pct;
    g_die[1].g_coh[2].u_sink.ready_pct = ready_pct;
  endtask

  function automatic bit sources_idle();
    return !g_die[0].s_tvalid && !g_die[1].s_tvalid && g_die[0].u_stream_src.left == 0 &&
           g_die[1].u_stream_src.left == 0 && !g_die[0].c_tx_valid[0] && !g_die[0].c_tx_valid[1] &&
           !g_die[0].c_tx_valid[2] && !g_die[1].c_tx_valid[0] && !g_die[1].c_tx_valid[1] &&
           !g_die[1].c_tx_valid[2];
  endfunction

  // stop the sources at packet ends, then wait for every owed transfer
  task automatic drain(input longint unsigned limit);
    longint unsigned start;
    traffic(0, 0, 100, 100, 0, 0);
    start = cycle;
    while (!(sources_idle() && model.outstanding(1) == 0) && cycle - start < limit) @(posedge clk);
    if (!sources_idle()) tb_error($sformatf("drain: sources still blocked after %0d cycles", limit));
    repeat (2000) @(posedge clk);
    model.final_check();
  endtask

  function automatic int unsigned delivered(input int unsigned dir, input int unsigned chan);
    return model.total(dir, chan, 1);
  endfunction

  function automatic int unsigned coh_delivered(input int unsigned dir);
    return delivered(dir, ChReq) + delivered(dir, ChSnp) + delivered(dir, ChRsp);
  endfunction

  function automatic string traffic_figures();
    return $sformatf("beats A>B=%0d B>A=%0d coh A>B=%0d B>A=%0d lost=%0d aborted=%0d",
                     delivered(0, ChStream), delivered(1, ChStream), coh_delivered(0), coh_delivered(1),
                     model.total(0, 0, 2) + model.total(0, 1, 2) + model.total(0, 2, 2) + model.total(0, 3, 2) +
                     model.total(1, 0, 2) + model.total(1, 1, 2) + model.total(1, 2, 2) + model.total(1, 3, 2),
                     model.aborted[0] + model.aborted[1]);
  endfunction

  function automatic string wire_figures();
    return $sformatf("flits=%0d payload=%0d idle=%0d control=%0d crc_ok=%0d max_msgs=%0d",
                     u_mon_ab.flits + u_mon_ba.flits, u_mon_ab.kinds[0] + u_mon_ba.kinds[0],
                     u_mon_ab.kinds[1] + u_mon_ba.kinds[1], u_mon_ab.kinds[2] + u_mon_ba.kinds[2],
                     u_mon_ab.crc_good + u_mon_ba.crc_good, u_mon_ab.max_msgs);
  endfunction

  // END CHECKS
  // The buffer never overflows and the sideband carries only good messages. Without resets, retrains or
  // sideband loss, no flit fails its CRC, no marker is wrong and no training fails.
  task automatic health_check(input bit clean);
    logic [31:0] value;
    logic [31:0] markers;
    for (int d = 0; d < NumDies; d++) begin
      reg_read(d, RegErrStatus, value);
      if (value[1]) tb_error($sformatf("die %s: receive buffer overflow flagged", die_name(d)));
      reg_read(d, RegCntSbDrop, value);
      if (value != 0) tb_error($sformatf("die %s: %0d sideband messages dropped on receipt", die_name(d), value));
      if (clean) begin
        reg_read(d, RegCntCrc, value);
        if (value != 0) tb_error($sformatf("die %s: %0d CRC errors on clean lanes", die_name(d), value));
        reg_read(d, RegCntRetrain, value);
        if (value != 0) tb_error($sformatf("die %s: %0d retrains on clean lanes", die_name(d), value));
        reg_read(d, RegCntTrainFail, value);
        if (value != 0) tb_error($sformatf("die %s: %0d failed trainings on clean lanes", die_name(d), value));
        markers = 0;
        for (int p = 0; p < NumLanes; p++) begin
          reg_read(d, RegCntMarker0 + 12'(4 * p), value);
          markers += value;
        end
        if (markers != 0) tb_error($sformatf("die %s: %0d marker errors on clean lanes", die_name(d), markers));
      end
    end
  endtask

  // the link-up interrupt of die A, enabled before training
  task automatic irq_check();
    logic [31:0] value;
    repeat (4) @(posedge clk);
    if (g_die[0].irq !== 1'b1) tb_error("die A: irq_o low with link_up pending and enabled");
    reg_read(DieA, RegIntStatus, value);
    if (!value[0]) tb_error($sformatf("die A: interrupt status %08h without link_up", value));
    reg_write(DieA, RegIntEnable, 32'h0);
    repeat (4) @(posedge clk);
    if (g_die[0].irq !== 1'b0) tb_error("die A: irq_o high with every interrupt disabled");
    reg_write(DieA, RegIntStatus, 32'h7F);
    irq_allowed[DieA] = 0;
  endtask

  // BRING-UP
  task automatic bring_up(input bit allow_reverse, input int unsigned dead_lanes, input bit random_dead,
                          input width_e max_width);
    draw_phy(allow_reverse, dead_lanes, random_dead);
    reset_both(16);
    if (irq_on_link_up) begin
      irq_allowed[DieA] = 1;
      reg_write(DieA, RegIntEnable, 32'h1);
    end
    if (max_width != WIDTH_X16) begin
      reg_write(DieA, RegCtrl, ctrl_value(1'b0, max_width, 1'b0));
      reg_write(DieA, RegCtrl, ctrl_value(1'b1, max_width, 1'b0));
    end
    poll_en = 1;
    wait_link_up(200000, linkup_cycles);
  endtask

  // TESTS
  `include "tests/ag_tb_test_link.svh"
  `include "tests/ag_tb_test_rate.svh"
  `include "tests/ag_tb_test_reset.svh"
  `include "tests/ag_tb_test_counters.svh"
  `include "tests/ag_tb_test_training.svh"
  `include "tests/ag_tb_test_training_edge.svh"
  `include "tests/ag_tb_test_lanes_oneway.svh"
  `include "tests/ag_tb_test_replay_ber.svh"

  // credit mirror, whose helpers the replay credit test uses
  `include "tests/ag_tb_test_credit_mirror.svh"

  // replay
  `include "tests/ag_tb_test_replay.svh"
  `include "tests/ag_tb_test_replay_hold.svh"

  // AXI bridge
  `include "tests/ag_tb_test_axi.svh"
  `include "tests/ag_tb_test_axi_iso.svh"
  `include "tests/ag_tb_test_reset_overtake.svh"
  `include "tests/ag_tb_test_regs.svh"

  // receive buffer
  `include "tests/ag_tb_test_credit.svh"

  // deterministic latency
  `include "tests/ag_tb_test_det.svh"

  // time sync
  `include "tests/ag_tb_test_time.svh"
  `include "tests/ag_tb_test_time_unit.svh"

  // deterministic sending side
  `include "tests/ag_tb_test_det_send.svh"
  `include "tests/ag_tb_test_det_writes.svh"
  `include "tests/ag_tb_test_det_nak.svh"

  // lane delay
  `include "tests/ag_tb_test_lane_delay.svh"

  // error counters
  `include "tests/ag_tb_test_error_counts.svh"

  // nak words with wrong lanes, and AM_INTERVAL lowered while disabled
  `include "tests/ag_tb_test_nak_lanes.svh"
  `include "tests/ag_tb_test_marker_drain.svh"

  // retrain triggers and arbiter weights
  `include "tests/ag_tb_test_retrain_cause.svh"
  `include "tests/ag_tb_test_wrr.svh"
  `include "tests/ag_tb_test_wrr_mixed.svh"

  // credit link messages and header returns
  `include "tests/ag_tb_test_link_credit.svh"
  `include "tests/ag_tb_test_hdr_credit.svh"

  // directed coverage
  `include "tests/ag_tb_test_mailbox.svh"
  `include "tests/ag_tb_test_bubble.svh"
  `include "tests/ag_tb_test_bad_form.svh"
  `include "tests/ag_tb_test_link_back.svh"
  `include "tests/ag_tb_test_flit_restart.svh"

  // restart at a warm link-up
  `include "tests/ag_tb_test_linkup_restart.svh"

  // cold flag after failed trainings
  `include "tests/ag_tb_test_cold_after.svh"

  // DISPATCH
  task automatic run_test(input string name);
    test_done = 0;
    irq_on_link_up = 0;
    figures = "";
    rtt[0] = '0;
    rtt[1] = '0;
    poll_en = 0;
    for (int d = 0; d < NumDies; d++) begin
      poll_hold[d] = 0;
      status_value[d] = '0;
      status_fresh[d] = 0;
      ups_seen[d] = 0;
      was_up[d] = 0;
    end
    if (ag_tb_crc32({FlitW{1'b0}} | 2048'h39_3837_3635_3433_3231, 0, 9) != 32'hCBF4_3926)
      tb_error("zlib crc32 over DPI-C does not give the check value of \"123456789\"");
    fork
      status_poller();
    join_none
    case (name)
      // link and lanes
      "link_x16":        test_link(WIDTH_X16, 0);
      "link_x8":         test_link(WIDTH_X8, 0);
      "link_x4":         test_link(WIDTH_X16, 12);
      "lanes":           test_lanes();
      "pattern_error":   test_pattern_error();

      // message rate and goodput
      "msgmax_x16":      test_small_messages(WIDTH_X16);
      "msgmax_x8":       test_small_messages(WIDTH_X8);
      "msgmax_x4":       test_small_messages(WIDTH_X4);
      "rate_x16":        test_rate_longest(WIDTH_X16);
      "rate_x8":         test_rate_longest(WIDTH_X8);
      "rate_x4":         test_rate_longest(WIDTH_X4);
      "goodput_x16":     test_goodput();
      "coh_stall":       test_coh_stall(WIDTH_X16);

      // resets, retrain and sideband loss
      "reset_a":         test_die_reset(DieA);
      "reset_b":         test_die_reset(DieB);
      "retrain":         test_retrain();
      "sideband_loss":   test_sideband_loss();
      "linkup_loss":     test_linkup_loss();
      "replay_ber_x16":  test_replay_ber(WIDTH_X16);
      "replay_ber_x4":   test_replay_ber(WIDTH_X4);
      "replay_axi":      test_replay_axi();

      // counters and registers
      "marker_count":    test_marker_count();

      // training
      "align_wait":      test_align_wait();
      "lanes_edge":      test_lanes_edge();
      "pattern_window":  test_pattern_window();
      "locked_ping":     test_locked_ping();
      "lanes_oneway":    test_lanes_oneway();
      "cold_after":      test_cold_after();

      // replay
      "replay_goodput":         test_replay_goodput();
      "replay_start_x16_short": test_replay_start(WIDTH_X16, 2);
      "replay_start_x16_long":  test_replay_start(WIDTH_X16, 40);
      "replay_start_x8_short":  test_replay_start(WIDTH_X8, 2);
      "replay_start_x8_long":   test_replay_start(WIDTH_X8, 40);
      "replay_start_x4_short":  test_replay_start(WIDTH_X4, 2);
      "replay_start_x4_long":   test_replay_start(WIDTH_X4, 40);
      "replay_hold_x16_short":  test_replay_start_hold(WIDTH_X16, 2);
      "replay_hold_x16_long":   test_replay_start_hold(WIDTH_X16, 40);
      "replay_hold_x8_short":   test_replay_start_hold(WIDTH_X8, 2);
      "replay_hold_x8_long":    test_replay_start_hold(WIDTH_X8, 40);
      "replay_hold_x4_short":   test_replay_start_hold(WIDTH_X4, 2);
      "replay_hold_x4_long":    test_replay_start_hold(WIDTH_X4, 40);
      "replay_wrap":            test_replay_wrap();
      "replay_lane_kill":       test_replay_lane_kill();
      "replay_credit":          test_replay_credit();
      "replay_retrain":         test_replay_retrain();
      "replay_widen":           test_replay_widen();
      "replay_idle":            test_replay_idle();
      "replay_window":          test_replay_window();
      "linkup_restart_x16":     test_linkup_restart(WIDTH_X16);
      "linkup_restart_x8":      test_linkup_restart(WIDTH_X8);

      // AXI bridge
      "axi_random":      test_axi_random();
      "axi_isolation":   test_axi_isolation();
      "axi_retrain":     test_axi_retrain();
      "axi_peer_reset":  test_axi_peer_reset();
      "axi_s1":          test_axi_s1();
      "axi_credit":      test_axi_credit();
      "axi_goodput":     test_axi_goodput();
      "axi_reset_a":     test_axi_die_reset(DieA);
      "axi_reset_b":     test_axi_die_reset(DieB);
      "axi_link_down":   test_axi_link_down();
      "axi_resp_drop":   test_axi_resp_drop();
      "axi_w_stall":     test_axi_w_stall(WIDTH_X16);
      "axi_w_stall_x4":  test_axi_w_stall(WIDTH_X4);
      "reset_overtake_a": test_reset_overtake(DieA);
      "reset_overtake_b": test_reset_overtake(DieB);
      "time_sync":       test_time_sync();
      "regs":            test_regs();
      "regs_saturate":   test_regs_saturate();

      // receive buffer
      "coh_data_mix":    test_coh_data_mix();
      "stream_stall":    test_stream_stall(WIDTH_X16);
      "coh_stall_x4":    test_coh_stall(WIDTH_X4);
      "stream_stall_x4": test_stream_stall(WIDTH_X4);

      // deterministic latency
      "det_x16":         test_det_width(WIDTH_X16);
      "det_x8":          test_det_width(WIDTH_X8);
      "det_x4":          test_det_width(WIDTH_X4);
      "det_min_x16":     test_det_min(WIDTH_X16);
      "det_min_x8":      test_det_min(WIDTH_X8);
      "det_min_x4":      test_det_min(WIDTH_X4);
      "det_min_low_x16": test_det_min(WIDTH_X16, 1, 64, 24);
      "det_change":      test_det_change();
      "det_retrain_x16": test_det_retrain(WIDTH_X16);
      "det_retrain_x4":  test_det_retrain(WIDTH_X4);
      "det_widen_x8":    test_det_widen(WIDTH_X8);
      "det_widen_x4":    test_det_widen(WIDTH_X4);

      // time sync
      "time_retrain":    test_time_retrain(100);
      "time_asym":       test_time_asym(6);
      "time_sync_crc":   test_time_sync_crc();
      "time_marker":     test_time_marker(6);
      "time_die_reset":  test_time_die_reset();
      "time_lost_beat":  test_time_lost_beat();
      "time_ctrl_sync":  test_time_ctrl_sync(10);

      // deterministic sending side
      "det_send_x16":    test_det_send(WIDTH_X16, 28, 2);
      "det_send_x8":     test_det_send(WIDTH_X8, 20, 2);
      "det_send_x4":     test_det_send(WIDTH_X4, 1, 2);
      "det_send_share1": test_det_send(WIDTH_X16, 10, 1);
      "det_writes_x16":  test_det_writes(WIDTH_X16);
      "det_writes_x4":   test_det_writes(WIDTH_X4);
      "det_nak_x16":     test_det_nak(WIDTH_X16);
      "det_nak_x8":      test_det_nak(WIDTH_X8);
      "det_nak_x4":      test_det_nak(WIDTH_X4);

      // lane delay
      "lane_delay_x16":  test_lane_delay(WIDTH_X16);
      "lane_delay_x8":   test_lane_delay(WIDTH_X8);
      "lane_delay_x4":   test_lane_delay(WIDTH_X4);

      // error counters
      "counts_clean":    test_counts_clean();
      "counts_crc":      test_counts_crc();

      // nak words with wrong lanes
      "nak_lanes_x16":   test_nak_lanes(WIDTH_X16, 2, 2);
      "nak_lanes_x8":    test_nak_lanes(WIDTH_X8, 40, 1);
      "nak_lanes_x4":    test_nak_lanes(WIDTH_X4, 2, 0);

      // AM_INTERVAL lowered while disabled
      "marker_drain":    marker_drain_case(30, 10);
      "marker_drain_wires": begin
        marker_drain_case(2, 10);
        marker_drain_case(16, 10);
        marker_drain_case(40, 10);
      end
      "marker_drain_late": begin
        marker_drain_case(30, 25);
        marker_drain_case(30, 40);
        marker_drain_case(40, 40);
        marker_drain_case(40, 60);
      end

      // retrain triggers and arbiter weights
      "marker_retrain":  test_marker_retrain();
      "replay_limit":    test_replay_limit();
      "wrr_share":       test_wrr_share();
      "wrr_mixed":       test_wrr_mixed();

      // credit link messages and header returns
      "link_credit_x16": test_link_credit(WIDTH_X16, 0);
      "link_credit_x4":  test_link_credit(WIDTH_X4, 0);
      "link_credit_x4_reset": test_link_credit(WIDTH_X4, -1);
      "hdr_credit_x16":  test_hdr_credit(WIDTH_X16);

      // credit mirror
      "regs_mirror":     test_regs_mirror();

      // directed coverage
      "mailbox_training": test_mailbox_training();
      "bubble_stop":     test_bubble_stop();
      "bad_form":        test_bad_form();
      "link_back":       test_link_back();
      "flit_restart":    test_flit_restart();

      default:           tb_error($sformatf("no test named %s", name));
    endcase
    test_done = 1;
  endtask

endclass

task automatic watchdog();
  while (cycle < watchdog_limit && (tb_errors == 0 || keep_going)) @(posedge clk);
  if (tb_errors == 0) tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
  repeat (10) @(posedge clk);
endtask

// A die sets its up flag only after an echo of one of its own pings, so each direction that carried the up
// flag must show a ping of its own and an echo on the other one.
function automatic void ping_check();
  if (u_mon_ab.up_flits != 0 && (u_mon_ab.pings == 0 || u_mon_ba.echoes == 0))
    tb_error($sformatf("ping tags: die A sent the up flag with %0d pings of its own and %0d echoes from B judged",
                       u_mon_ab.pings, u_mon_ba.echoes));
  if (u_mon_ba.up_flits != 0 && (u_mon_ba.pings == 0 || u_mon_ab.echoes == 0))
    tb_error($sformatf("ping tags: die B sent the up flag with %0d pings of its own and %0d echoes from A judged",
                       u_mon_ba.pings, u_mon_ab.echoes));
endfunction

function automatic void finish_test();
  string tags;
  ping_check();
  tags = $sformatf("tags A>B %s B>A %s", u_mon_ab.ping_figures(), u_mon_ba.ping_figures());
  if (tb_errors == 0 && test_done)
    $display("PASS %s seed=%0d cycles=%0d %s %s", test_name, seed, cycle, figures, tags);
  else
    $display("FAIL %s seed=%0d cycles=%0d errors=%0d %s %s", test_name, seed, cycle, tb_errors, figures, tags);
  $finish;
endfunction
