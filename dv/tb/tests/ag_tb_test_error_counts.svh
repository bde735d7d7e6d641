// ERROR COUNTERS
typedef struct {
  logic [31:0] crc;
  logic [31:0] retrain;
  logic [31:0] train_fail;
  logic [31:0] nak;
  logic [31:0] replay;
  logic [31:0] timeout;
  logic [31:0] late;
  logic [31:0] dropped;
  logic [31:0] aborted;
  logic [31:0] coh_lost;
  logic [31:0] sb_drop;
  logic [31:0] replay_retrain;
  logic [31:0] marker[NumLanes];
  logic [31:0] axi_slverr;
  logic [31:0] axi_wfill;
  logic [31:0] axi_resp_drop;
} error_counts_t;

task automatic read_error_counts(input int unsigned die, output error_counts_t counts);
  reg_read(die, RegCntCrc, counts.crc);
  reg_read(die, RegCntRetrain, counts.retrain);
  reg_read(die, RegCntTrainFail, counts.train_fail);
  reg_read(die, RegCntNak, counts.nak);
  reg_read(die, RegCntReplay, counts.replay);
  reg_read(die, RegCntTimeout, counts.timeout);
  reg_read(die, RegCntLate, counts.late);
  reg_read(die, RegCntDropped, counts.dropped);
  reg_read(die, RegCntAborted, counts.aborted);
  reg_read(die, RegCntCohLost, counts.coh_lost);
  reg_read(die, RegCntSbDrop, counts.sb_drop);
  reg_read(die, RegCntReplayRetrain, counts.replay_retrain);
  for (int p = 0; p < NumLanes; p++) reg_read(die, RegCntMarker0 + 12'(4 * p), counts.marker[p]);
  reg_read(die, RegCntAxiSlverr, counts.axi_slverr);
  reg_read(die, RegCntAxiWfill, counts.axi_wfill);
  reg_read(die, RegCntRespDrop, counts.axi_resp_drop);
endtask

function automatic void expect_count(input string event_name, input int unsigned die, input string name,
                                     input logic [31:0] value, input int unsigned expected);
  if (value !== 32'(expected))
    tb_error($sformatf("after %s: die %s %s reads %0d, expected %0d", event_name, die_name(die), name, value, expected));
endfunction

// Counters that only errors on the lanes move. The specification keeps them at zero through retrains of every
// cause and a reset of either die when no bit is corrupted.
function automatic void expect_lane_counts_zero(input string event_name, input int unsigned die,
                                                input error_counts_t counts);
  expect_count(event_name, die, "CNT_CRC", counts.crc, 0);
  for (int p = 0; p < NumLanes; p++)
    expect_count(event_name, die, $sformatf("CNT_MARKER%0d", p), counts.marker[p], 0);
  expect_count(event_name, die, "CNT_TRAIN_FAIL", counts.train_fail, 0);
  expect_count(event_name, die, "CNT_TIMEOUT", counts.timeout, 0);
  expect_count(event_name, die, "CNT_LATE", counts.late, 0);
  expect_count(event_name, die, "CNT_SB_DROP", counts.sb_drop, 0);
  expect_count(event_name, die, "CNT_REPLAY_RETRAIN", counts.replay_retrain, 0);
endfunction

// With every transfer delivered and acknowledged before the event, nothing is resent, dropped or cut.
function automatic void expect_all_counts_zero(input string event_name, input int unsigned die,
                                               input error_counts_t counts, input int unsigned retrains);
  expect_lane_counts_zero(event_name, die, counts);
  expect_count(event_name, die, "CNT_RETRAIN", counts.retrain, retrains);
  expect_count(event_name, die, "CNT_NAK", counts.nak, 0);
  expect_count(event_name, die, "CNT_REPLAY", counts.replay, 0);
  expect_count(event_name, die, "CNT_DROPPED", counts.dropped, 0);
  expect_count(event_name, die, "CNT_ABORTED", counts.aborted, 0);
  expect_count(event_name, die, "CNT_COH_LOST", counts.coh_lost, 0);
  expect_count(event_name, die, "CNT_AXI_SLVERR", counts.axi_slverr, 0);
  expect_count(event_name, die, "CNT_AXI_WFILL", counts.axi_wfill, 0);
  expect_count(event_name, die, "CNT_AXI_RESP_DROP", counts.axi_resp_drop, 0);
endfunction

function automatic string error_counts_text(input error_counts_t counts);
  int unsigned markers;
  markers = 0;
  for (int p = 0; p < NumLanes; p++) markers += counts.marker[p];
  return $sformatf("crc=%0d retrain=%0d nak=%0d replay=%0d markers=%0d dropped=%0d coh_lost=%0d", counts.crc,
                   counts.retrain, counts.nak, counts.replay, markers, counts.dropped, counts.coh_lost);
endfunction

// Link events: 0 register retrain of die A, 1 register retrain of die B, 2 CTRL.link_en of die B cleared
// and set, 3 reset of die A, 4 reset of die B. A register retrain is a peer retrain for the other die. Only the
// register retrains are warm.
localparam int unsigned EventRetrainA = 0;
localparam int unsigned EventRetrainB = 1;
localparam int unsigned EventLinkEnB = 2;
localparam int unsigned EventResetA = 3;
localparam int unsigned EventResetB = 4;

function automatic string event_text(input int unsigned kind);
  case (kind)
    EventRetrainA: return "register retrain of die A";
    EventRetrainB: return "register retrain of die B";
    EventLinkEnB:  return "link_en of die B cleared and set";
    EventResetA:   return "reset of die A";
    default:       return "reset of die B";
  endcase
endfunction

// Runs one event, waits for the link to come back and adds the retrains each die must count. A reset die
// starts again from zero.
task automatic link_event(input int unsigned kind, inout int unsigned retrains[NumDies]);
  longint unsigned relink;
  case (kind)
    EventRetrainA, EventRetrainB: begin
      model.warm_retrain(cycle);
      reg_write((kind == EventRetrainA) ? DieA : DieB, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
      wait_link_down((kind == EventRetrainA) ? DieB : DieA, 20000);
      retrains[DieA]++;
      retrains[DieB]++;
    end
    EventLinkEnB: begin
      // Leaving up for disabled is no retrain, and the peer retrains when its lanes see the end of the words.
      // While disabled the subordinate port answers requests with SLVERR, so its readies may rise.
      axi_ready_check[DieB] = 0;
      reg_write(DieB, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
      wait_link_down(DieA, 20000);
      repeat (200 + $urandom % 800) @(posedge clk);
      reg_write(DieB, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
      retrains[DieA]++;
    end
    default: begin
      reset_die((kind == EventResetA) ? DieA : DieB, 20 + $urandom % 20);
      wait_link_down((kind == EventResetA) ? DieB : DieA, 20000);
      retrains[(kind == EventResetA) ? DieA : DieB] = 0;
      retrains[(kind == EventResetA) ? DieB : DieA]++;
    end
  endcase
  wait_link_up(200000, relink);
  axi_ready_check[DieB] = axi_ready_check[DieA];
endtask

// NO BIT ERRORS
// Stream, coherence and AXI traffic both ways on a drawn wire with lane reversal and repair. First every event
// comes with the traffic drained, so that afterwards every counter of both dies but CNT_RETRAIN must read
// zero. Then the warm retrains and the resets come under traffic, where transfers in flight may be resent or
// dropped, and the counters of lane errors, training failures, timeouts and sideband drops must still read
// zero.
task automatic test_counts_clean();
  int unsigned retrains[NumDies];
  int unsigned events;
  error_counts_t counts[NumDies];
  bring_up(1'b1, 2, 1'b1, WIDTH_X16);
  axi_randomize();
  retrains = '{0, 0};
  events = 0;

  // events on a quiet link
  for (int kind = EventRetrainA; kind <= EventResetB; kind++) begin
    traffic(1, 1, 80, 70, 50, 0);
    axi_enable(1, 1);
    repeat (2000 + $urandom % 1000) @(posedge clk);
    axi_drain(40000);
    drain(20000);
    link_event(kind, retrains);
    events++;
    repeat (2000) @(posedge clk);
    for (int d = 0; d < NumDies; d++) begin
      read_error_counts(d, counts[d]);
      expect_all_counts_zero($sformatf("%s on a quiet link", event_text(kind)), d, counts[d], retrains[d]);
    end
  end

  // events under traffic
  traffic(1, 1, 80, 70, 50, 0);
  for (int round = 0; round < 2; round++) begin
    for (int kind = EventRetrainA; kind <= EventResetB; kind++) begin
      if (kind == EventLinkEnB) continue;
      repeat (1500 + $urandom % 1000) @(posedge clk);
      link_event(kind, retrains);
      events++;
      repeat (1000) @(posedge clk);
      for (int d = 0; d < NumDies; d++) begin
        read_error_counts(d, counts[d]);
        expect_lane_counts_zero($sformatf("%s under traffic", event_text(kind)), d, counts[d]);
        expect_count($sformatf("%s under traffic", event_text(kind)), d, "CNT_RETRAIN", counts[d].retrain,
                     retrains[d]);
      end
    end
  end
  drain(40000);
  health_check(0);
  figures = $sformatf("events=%0d A: %s B: %s %s %s", events, error_counts_text(counts[DieA]),
                      error_counts_text(counts[DieB]), traffic_figures(), phy_figures());
endtask

// BIT ERRORS
// Bit errors on every lane both ways, on a wire of 2 to 8 cycles, with the CRC, marker and replay retrain
// triggers off. The PHY model flips bits on a direction only while the receiving die's own lanes have carried
// flits for a while, so every flit it corrupts reaches that die in its flit states or, when the die has just
// left them, within its 64 cycles of taking flits, because the peer stops within a wire delay and a receive
// path of the end of its words. Such a flit counts once in CNT_CRC if it was sent whole. A flit that its sender
// cut short at a link exit is dropped without a count. A reset die's count starts again from the flits that
// began after its reset.
localparam int unsigned CountErrorPpm = 20;

task automatic error_count_setup(input int unsigned die);
  reg_write(die, RegCrcThresh, 32'h0000_1000);
  reg_write(die, RegMarkerThresh, 32'h0);
  reg_write(die, RegReplayTimeout, 32'h0000_0400);
endtask

function automatic int unsigned corrupted_since(input int unsigned dir, input int unsigned first_serial);
  int unsigned count;
  count = 0;
  foreach (u_phy.corrupt_set[dir][serial])
    if (serial >= first_serial && serial < u_phy.serial_done[dir] && !u_phy.cut_set[dir].exists(serial)) count++;
  return count;
endfunction

task automatic check_crc_counts(input string stage, input int unsigned first_serial[NumDirs],
                                inout int unsigned least);
  logic [31:0] value;
  int unsigned expected;
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntCrc, value);
    expected = corrupted_since(1 - d, first_serial[1-d]);
    if (value != expected)
      tb_error($sformatf({"after %s: die %s CNT_CRC %0d, the PHY model corrupted %0d flits sent whole towards it ",
                          "from flit %0d on (%0d corrupted in all, %0d cut short)"}, stage, die_name(d), value,
                         expected, first_serial[1-d], u_phy.flits_corrupted[1-d], u_phy.corrupted_cut(1 - d)));
    if (expected < least) least = expected;
  end
endtask

task automatic test_counts_crc();
  int unsigned retrains[NumDies];
  int unsigned first_serial[NumDirs];
  int unsigned least;
  int unsigned sessions;
  logic [31:0] value;
  longint unsigned relink;
  draw_phy(1'b1, 0, 1'b0);
  wire_delay = 2 + $urandom % 7;
  for (int d = 0; d < NumDirs; d++) begin
    u_phy.wire_delay[d] = wire_delay;
    u_phy.errors_flit_mode_only[d] = 1;
  end
  reset_both(16);
  for (int d = 0; d < NumDies; d++) error_count_setup(d);
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  check_link_shape(16);
  retrains = '{0, 0};
  first_serial = '{0, 0};
  least = '1;
  traffic(1, 1, 80, 70, 50, 0);
  repeat (1000) @(posedge clk);

  // steady link
  sessions = u_mon_ab.sessions + u_mon_ba.sessions;
  lane_errors(CountErrorPpm);
  repeat (8000) @(posedge clk);
  lane_errors(0);
  repeat (300) @(posedge clk);
  if (u_mon_ab.sessions + u_mon_ba.sessions != sessions || u_phy.corrupted_cut(0) + u_phy.corrupted_cut(1) != 0)
    tb_error("the link left the flit states while the triggers were off");
  check_crc_counts("the steady link", first_serial, least);

  // errors through each event
  for (int kind = EventRetrainA; kind <= EventResetB; kind++) begin
    if (kind == EventLinkEnB) continue;
    lane_errors(CountErrorPpm);
    repeat (2000 + $urandom % 1000) @(posedge clk);
    if (kind == EventResetA || kind == EventResetB) begin
      fork
        begin
          int unsigned die;
          die = (kind == EventResetA) ? DieA : DieB;
          while (rst_n[die]) @(posedge clk);
          // the reset die's lanes stop at once, so no flit towards it is corrupted from here on
          @(posedge clk);
          first_serial[1-die] = u_phy.serial_next[1-die];
          while (!rst_n[die]) @(posedge clk);
          error_count_setup(die);
        end
      join_none
    end
    link_event(kind, retrains);
    repeat (5000) @(posedge clk);
    lane_errors(0);
    repeat (300) @(posedge clk);
    check_crc_counts(event_text(kind), first_serial, least);
    for (int d = 0; d < NumDies; d++) begin
      reg_read(d, RegCntRetrain, value);
      expect_count(event_text(kind), d, "CNT_RETRAIN", value, retrains[d]);
    end
  end

  drain(40000);
  health_check(0);
  if (least < 20) tb_error($sformatf("only %0d corrupted flits in one direction, too few to show the count", least));
  figures = $sformatf("ppm=%0d corrupted whole A>B=%0d B>A=%0d cut A>B=%0d B>A=%0d bit_errors=%0d %s %s",
                      CountErrorPpm, corrupted_since(0, 0), corrupted_since(1, 0), u_phy.corrupted_cut(0),
                      u_phy.corrupted_cut(1), u_phy.bit_errors[0] + u_phy.bit_errors[1], traffic_figures(),
                      phy_figures());
endtask
