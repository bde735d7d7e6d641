// REPLAY HELPERS
localparam int unsigned ReplayWindowFlits = 32;
localparam int unsigned ReplayStartMargin = 8;

typedef struct {
  logic [31:0] crc;
  logic [31:0] nak;
  logic [31:0] replay;
  logic [31:0] timeout;
  logic [31:0] retrain;
} replay_counts_t;

task automatic read_replay_counts(input int unsigned die, output replay_counts_t counts);
  reg_read(die, RegCntCrc, counts.crc);
  reg_read(die, RegCntNak, counts.nak);
  reg_read(die, RegCntReplay, counts.replay);
  reg_read(die, RegCntTimeout, counts.timeout);
  reg_read(die, RegCntRetrain, counts.retrain);
endtask

function automatic string counts_text(input string die, input replay_counts_t counts);
  return $sformatf("%s: crc=%0d nak=%0d replay=%0d timeout=%0d retrain=%0d", die, counts.crc, counts.nak, counts.replay,
                   counts.timeout, counts.retrain);
endfunction

// an ack carries the receiver's expected sequence, the first flit it leaves unacked
function automatic logic [7:0] ack_next(input logic [7:0] ack_seq);
  return ack_seq;
endfunction

function automatic int unsigned flit_cycles(input width_e width);
  return 64 / width_lanes(width);
endfunction

function automatic int unsigned injected(input int unsigned dir, input flit_kind_e kind);
  return u_phy.flit_error_count(dir, int'(kind));
endfunction

function automatic int unsigned injected_all(input int unsigned dir);
  return u_phy.flit_error_count(dir, -1);
endfunction

task automatic bring_up_wire(input width_e max_width, input int unsigned delay, input int unsigned dead_lanes,
                             input bit even_skew = 0);
  draw_phy(1'b0, dead_lanes, 1'b0);
  if (even_skew) for (int p = 0; p < NumLanes; p++) u_phy.skew[1][p] = u_phy.skew[0][p];
  wire_delay = delay;
  for (int d = 0; d < NumDirs; d++) u_phy.wire_delay[d] = delay;
  reset_both(16);
  if (max_width != WIDTH_X16) begin
    reg_write(DieA, RegCtrl, ctrl_value(1'b0, max_width, 1'b0));
    reg_write(DieA, RegCtrl, ctrl_value(1'b1, max_width, 1'b0));
  end
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
endtask

// corrupt the next payload flit of a direction and wait for the replay of its sequence on the same lanes
task automatic corrupt_and_wait(input int unsigned dir, output int unsigned error_index, output int restart_index);
  int unsigned prior;
  int unsigned logged;
  prior = u_phy.flit_errors[dir].size();
  logged = (dir == 0) ? u_mon_ab.restart_log.size() : u_mon_ba.restart_log.size();
  u_phy.corrupt_next(dir, int'(FLIT_PAYLOAD), -1, 1);
  wait_replay(dir, prior, logged, error_index, restart_index);
endtask

// wait for an armed corruption to hit, then for the replay of its sequence
task automatic wait_replay(input int unsigned dir, input int unsigned prior, input int unsigned logged,
                           output int unsigned error_index, output int restart_index);
  longint unsigned start;
  int unsigned seq;
  start = cycle;
  while (u_phy.flit_errors[dir].size() == prior && cycle - start < 5000) @(posedge clk);
  error_index = prior;
  restart_index = -1;
  if (u_phy.flit_errors[dir].size() == prior) begin
    tb_error($sformatf("%s: no payload flit to corrupt in 5000 cycles", dir_name(dir)));
    u_phy.target_left[dir] = 0;
    return;
  end
  seq = u_phy.flit_errors[dir][prior].seq;
  start = cycle;
  while (restart_index < 0 && cycle - start < 20000) begin
    @(posedge clk);
    if (dir == 0) begin
      for (int i = logged; i < u_mon_ab.restart_log.size(); i++)
        if (u_mon_ab.restart_log[i].seq == 8'(seq) && u_mon_ab.restart_log[i].back) begin
          restart_index = i;
          break;
        end
    end else begin
      for (int i = logged; i < u_mon_ba.restart_log.size(); i++)
        if (u_mon_ba.restart_log[i].seq == 8'(seq) && u_mon_ba.restart_log[i].back) begin
          restart_index = i;
          break;
        end
    end
  end
  if (restart_index < 0)
    tb_error($sformatf("%s: payload flit %0d corrupted, no replay from it within 20000 cycles", dir_name(dir), seq));
endtask

// Nak words on the wire equal CNT_NAK of the die that sent them, and every backward step of the sequence on
// the wire is one of the restarts in CNT_REPLAY.
function automatic void check_replay_counts(input replay_counts_t counts[NumDies]);
  int unsigned naks;
  int unsigned back;
  for (int d = 0; d < NumDies; d++) begin
    naks = (d == 0) ? u_mon_ab.naks : u_mon_ba.naks;
    back = 0;
    if (d == 0) begin
      foreach (u_mon_ab.restart_log[i]) if (u_mon_ab.restart_log[i].back) back++;
    end else begin
      foreach (u_mon_ba.restart_log[i]) if (u_mon_ba.restart_log[i].back) back++;
    end
    if (counts[d].nak != naks)
      tb_error($sformatf("die %s: CNT_NAK %0d, %0d nak words on its lanes", die_name(d), counts[d].nak, naks));
    if (counts[d].replay < back)
      tb_error($sformatf("die %s: CNT_REPLAY %0d, %0d restarts seen on its lanes", die_name(d), counts[d].replay,
                         back));
    if (counts[d].timeout > counts[d].replay)
      tb_error($sformatf("die %s: %0d timeouts but %0d replays", die_name(d), counts[d].timeout, counts[d].replay));
  end
endfunction

function automatic int unsigned all_delivered();
  int unsigned count;
  count = 0;
  for (int d = 0; d < NumDirs; d++) count += delivered(d, ChStream) + coh_delivered(d);
  return count;
endfunction

// USE CASE THREE
// One flit in 2,000 of every kind is corrupted in both directions, so payload, acks and naks are lost. The
// goodput in transfers per cycle is measured first without errors and then with them, on the same link.
task automatic test_replay_goodput();
  int unsigned phase;
  int unsigned start_count;
  longint unsigned start;
  real clean;
  real noisy;
  replay_counts_t counts[NumDies];
  if (!$value$plusargs("phase=%d", phase)) phase = 60000;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  check_link_shape(16);
  traffic(1, 1, 100, 100, 30, 1);
  repeat (2000) @(posedge clk);

  start = cycle;
  start_count = all_delivered();
  repeat (phase) @(posedge clk);
  clean = real'(all_delivered() - start_count) / real'(cycle - start);

  for (int d = 0; d < NumDirs; d++) begin
    for (int k = 0; k < 3; k++) u_phy.flit_error_kinds[d][k] = 1;
    u_phy.flit_error_every[d] = 2000;
  end
  start = cycle;
  start_count = all_delivered();
  repeat (phase) @(posedge clk);
  noisy = real'(all_delivered() - start_count) / real'(cycle - start);
  for (int d = 0; d < NumDirs; d++) u_phy.flit_error_every[d] = 0;

  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  figures = $sformatf({"goodput clean=%.4f noisy=%.4f transfers/cycle ratio=%.4f (target 0.90) ",
                       "injected A>B=%0d (payload %0d) B>A=%0d (payload %0d) replays A>B=%0d B>A=%0d ",
                       "replayed_flits=%0d %s %s %s %s"}, clean, noisy, noisy / clean, injected_all(0),
                      injected(0, FLIT_PAYLOAD), injected_all(1), injected(1, FLIT_PAYLOAD), u_mon_ab.restarts,
                      u_mon_ba.restarts, u_mon_ab.replayed_flits + u_mon_ba.replayed_flits,
                      counts_text("A", counts[DieA]), counts_text("B", counts[DieB]), traffic_figures(),
                      phy_figures());
  if (noisy < 0.9 * clean)
    tb_error($sformatf("goodput with errors %.4f is below 90%% of %.4f without", noisy, clean));
  for (int d = 0; d < NumDirs; d++) begin
    if (injected(d, FLIT_PAYLOAD) == 0)
      tb_error($sformatf("%s: no payload flit was corrupted, the test shows nothing", dir_name(d)));
    if (counts[1-d].crc != injected_all(d))
      tb_error($sformatf("die %s counted %0d CRC errors, %0d flits were corrupted towards it", die_name(1 - d),
                         counts[1-d].crc, injected_all(d)));
    if (counts[d].retrain != 0) tb_error($sformatf("die %s retrained", die_name(d)));
  end
  if (u_mon_ab.restarts == 0 || u_mon_ba.restarts == 0) tb_error("no replay seen on the wire in one direction");
  health_check(0);
endtask

// REPLAY START
// Both ends are taken on the sender's lanes. With L the first word of the flit after the lost one, the nak
// decision falls in L + D + W + 2, and the first resent word must follow by RTT.rtt + 8 cycles. The loop
// figure adds the one-way delay back, so it is the time until the resent flit reaches the receiver.
int start_worst_loop;
int start_worst_tx;
int unsigned start_samples;

task automatic replay_start_sample(input int unsigned dir, input width_e width);
  int unsigned error_index;
  int restart_index;
  longint unsigned reveal_at;
  int tx;
  corrupt_and_wait(dir, error_index, restart_index);
  if (restart_index < 0) return;
  void'(replay_start_check(dir, width, error_index, restart_index, reveal_at, tx));
endtask

// nak decision to first resent word for one corrupted flit, checked against the bound
function automatic bit replay_start_check(input int unsigned dir, input width_e width, input int unsigned error_index,
                                          input int restart_index, output longint unsigned reveal_at, output int tx);
  longint unsigned error_at;
  longint unsigned replay_at;
  int reveal_kind;
  int loop;
  int bound;
  int one_way;
  error_at = u_phy.flit_errors[dir][error_index].at;
  replay_at = (dir == 0) ? u_mon_ab.restart_log[restart_index].at : u_mon_ba.restart_log[restart_index].at;
  reveal_at = 0;
  reveal_kind = -1;
  tx = 0;
  if (dir == 0) begin
    foreach (u_mon_ab.start_log[i])
      if (u_mon_ab.start_log[i].at > error_at) begin
        reveal_at = u_mon_ab.start_log[i].at;
        reveal_kind = int'(u_mon_ab.start_kind[i]);
        break;
      end
  end else begin
    foreach (u_mon_ba.start_log[i])
      if (u_mon_ba.start_log[i].at > error_at) begin
        reveal_at = u_mon_ba.start_log[i].at;
        reveal_kind = int'(u_mon_ba.start_kind[i]);
        break;
      end
  end
  if (reveal_kind < 0) begin
    tb_error($sformatf("%s: no flit seen after the corrupted one", dir_name(dir)));
    return 0;
  end
  one_way = int'(rtt[dir][31:16]);
  loop = int'(replay_at - reveal_at) - int'(flit_cycles(width)) - 2;
  tx = loop - one_way;
  bound = int'(rtt[dir][15:0]) + int'(ReplayStartMargin);
  start_samples++;
  if (loop > start_worst_loop) start_worst_loop = loop;
  if (tx > start_worst_tx) start_worst_tx = tx;
  if (tx > bound)
    tb_error($sformatf("%s: first resent word of flit %0d on the lanes %0d cycles after the nak decision, bound %0d",
                       dir_name(dir), u_phy.flit_errors[dir][error_index].seq, tx, bound));
  return 1;
endfunction

task automatic test_replay_start(input width_e max_width, input int unsigned delay);
  replay_counts_t counts[NumDies];
  start_worst_loop = 0;
  start_worst_tx = 0;
  start_samples = 0;
  bring_up_wire(max_width, delay, 0);
  check_link_shape(width_lanes(max_width));
  traffic(1, 0, 100, 100, 0, 1);
  repeat (1500) @(posedge clk);
  for (int i = 0; i < 24; i++) begin
    replay_start_sample(i % 2, max_width);
    repeat (300 + $urandom % 400) @(posedge clk);
  end
  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf({"width=x%0d wire=%0d rtt=%0d/%0d bound=%0d worst nak-to-resent-word=%0d ",
                       "worst until it reaches the receiver=%0d samples=%0d %s %s %s"}, width_lanes(max_width),
                      delay + 1, rtt[0][15:0], rtt[1][15:0], int'(rtt[0][15:0]) + ReplayStartMargin, start_worst_tx,
                      start_worst_loop, start_samples, counts_text("A", counts[DieA]), counts_text("B", counts[DieB]),
                      traffic_figures());
  if (start_samples < 20) tb_error($sformatf("only %0d replay start samples", start_samples));
endtask

// CORNER CASES
// replays that run across the sequence wrap, one of them hit again on its first replay
task automatic test_replay_wrap();
  longint unsigned start;
  replay_counts_t counts[NumDies];
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(1, 1, 100, 100, 20, 1);
  for (int round = 0; round < 3; round++) begin
    start = cycle;
    while (!(u_mon_ab.new_seq >= 8'd200 && u_mon_ab.new_seq < 8'd240) && cycle - start < 20000) @(posedge clk);
    u_phy.corrupt_next(0, int'(FLIT_PAYLOAD), (round == 1) ? 255 : 253 + round, (round == 2) ? 2 : 1);
    start = cycle;
    while (u_phy.target_left[0] != 0 && cycle - start < 20000) @(posedge clk);
    if (u_phy.target_left[0] != 0) tb_error($sformatf("round %0d: target flit never sent", round));
    repeat (1000) @(posedge clk);
  end
  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf("replays across the wrap=%0d restarts=%0d replayed=%0d injected=%0d %s %s %s",
                      u_mon_ab.replay_wraps, u_mon_ab.restarts, u_mon_ab.replayed_flits, injected_all(0),
                      counts_text("A", counts[DieA]), counts_text("B", counts[DieB]), traffic_figures());
  if (u_mon_ab.replay_wraps < 3)
    tb_error($sformatf("wire A>B: %0d replays ran across the sequence wrap, 3 expected", u_mon_ab.replay_wraps));
endtask

// a lane dies while a replay runs, and training falls to x8
task automatic test_replay_lane_kill();
  int unsigned error_index;
  int restart_index;
  logic [NumLanes-1:0] lanes;
  int unsigned lane;
  longint unsigned relink;
  replay_counts_t counts[NumDies];
  bring_up(1'b0, 2, 1'b0, WIDTH_X16);
  check_link_shape(16);
  traffic(1, 1, 90, 80, 40, 0);
  repeat (2000) @(posedge clk);
  corrupt_and_wait(0, error_index, restart_index);
  lanes = expected_lanes(16);
  lane = $urandom % 16;
  for (int p = 0; p < NumLanes; p++)
    if (lanes[p]) begin
      if (lane == 0) begin
        lane = p;
        break;
      end
      lane--;
    end
  dead_mask[lane] = 1'b1;
  for (int d = 0; d < NumDirs; d++) u_phy.dead[d][lane] = 1'b1;
  wait_link_down(DieB, 40000);
  wait_link_up(200000, relink);
  check_link_shape(16);
  repeat (4000) @(posedge clk);
  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf("killed lane=%0d relink=%0d width=x%0d %s %s %s %s", lane, relink, expected_width(16),
                      counts_text("A", counts[DieA]), counts_text("B", counts[DieB]), traffic_figures(),
                      phy_figures());
  if (expected_width(16) != 8) tb_error("the lane kill did not force x8");
endtask

// Credit returns of the coherence response class are lost in corrupted flits B to A and come back through
// the replay. Every message carries data, so it takes a head and a data credit. A stalled response port on B
// must then fill both of B's stores to exactly the reservation plus the cap of the class: a lost return
// leaves them short, and a doubled one overfills them. The CRC retrain trigger of die A is off, so the
// returns come back through replayed flits and not through a link-up.
task automatic test_replay_credit();
  logic [31:0] head_credit;
  logic [31:0] data_credit;
  logic [31:0] pool;
  logic [31:0] status;
  logic [31:0] data_used;
  int unsigned expected_head;
  int unsigned expected_data;
  int unsigned hits;
  int unsigned prior;
  longint unsigned start;
  replay_counts_t counts[NumDies];
  credit_advert_t advert[NumDies];
  int unsigned free[2][NumClasses];
  int unsigned shared[2][NumClasses];
  int unsigned pools_free[2];
  int unsigned sent;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  reg_write(DieA, RegCrcThresh, 32'h0000_1000);
  for (int d = 0; d < NumDies; d++) read_advert(d, advert[d]);
  reg_read(DieB, RegCredit0 + 12'(16 * CLS_CRSP + 8), head_credit);
  reg_read(DieB, RegCredit0 + 12'(16 * CLS_CRSP + 12), data_credit);
  reg_read(DieB, RegPoolActive, pool);
  expected_head = int'(head_credit[8:0]) + ((head_credit[24:16] < pool[8:0]) ? int'(head_credit[24:16]) : int'(pool[8:0]));
  expected_data = int'(data_credit[8:0]) + ((data_credit[24:16] < pool[24:16]) ? int'(data_credit[24:16]) :
                                            int'(pool[24:16]));
  // every message carries data and needs both kinds at once, so the kind that runs out first bounds both stores
  if (expected_data < expected_head) expected_head = expected_data;
  else expected_data = expected_head;

  // response messages A to B, stream B to A carries the returns
  g_die[0].g_coh[2].u_src.enable = 1;
  g_die[0].g_coh[2].u_src.valid_pct = 100;
  g_die[0].g_coh[2].u_src.data_pct = 100;
  g_die[1].u_stream_src.enable = 1;
  g_die[1].u_stream_src.valid_pct = 60;
  repeat (1000) @(posedge clk);
  hits = 0;
  for (int i = 0; i < 8; i++) begin
    prior = u_phy.flit_errors[1].size();
    u_phy.corrupt_next_credit(1, -1, 1);
    start = cycle;
    while (u_phy.flit_errors[1].size() == prior && cycle - start < 5000) @(posedge clk);
    if (u_phy.flit_errors[1].size() != prior) hits++;
    u_phy.target_left[1] = 0;
    repeat (200 + $urandom % 300) @(posedge clk);
  end
  if (hits < 8) tb_error($sformatf("only %0d of 8 flits with a credit return were found to corrupt", hits));

  // fill B's buffer through the stalled response port
  g_die[1].g_coh[2].u_sink.ready_pct = 0;
  g_die[1].u_stream_src.enable = 0;
  start = cycle;
  while (cycle - start < 40000) begin
    prior = g_die[0].g_coh[2].u_src.messages;
    repeat (2000) @(posedge clk);
    if (g_die[0].g_coh[2].u_src.messages == prior) break;
  end
  reg_read(DieB, RegStatus, status);
  reg_read(DieB, RegDataUsed, data_used);

  // the sender's mirror of B's stores shows the same fill, and every credit back after the drain
  mirror_fill(advert[DieB], int'(CLS_CRSP), free, shared, pools_free, sent);
  check_mirror("behind the stalled response port", DieA, free, shared, pools_free);
  g_die[0].g_coh[2].u_src.enable = 0;
  g_die[1].g_coh[2].u_sink.ready_pct = 100;
  drain(40000);
  check_mirror_rest("after the drain", DieA, advert[DieB]);
  check_mirror_rest("after the drain", DieB, advert[DieA]);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf({"credit returns corrupted=%0d B holds head=%0d data=%0d expected %0d and %0d ",
                       "returns B>A head=%0d data=%0d messages A>B=%0d %s %s %s"}, hits, status[24:16], data_used[8:0],
                      expected_head, expected_data, u_mon_ba.credit_returns[CLS_CRSP],
                      u_mon_ba.credit_returns[CLS_CRSP+3], u_mon_ab.msgs_new[CLS_CRSP], counts_text("A", counts[DieA]),
                      counts_text("B", counts[DieB]), traffic_figures());
  if (int'(status[24:16]) != expected_head || int'(data_used[8:0]) != expected_data)
    tb_error($sformatf({"die B holds %0d head and %0d data entries behind its stalled response port, reservation ",
                        "plus cap is %0d and %0d"}, status[24:16], data_used[8:0], expected_head, expected_data));
  if (counts[DieA].retrain != 0 || counts[DieB].retrain != 0)
    tb_error($sformatf("retrains A=%0d B=%0d, the returns must come back through replay", counts[DieA].retrain,
                       counts[DieB].retrain));
  for (int k = int'(CLS_CRSP); k <= int'(CLS_CRSP) + 3; k += 3)
    if (u_mon_ba.credit_returns[k] != u_mon_ab.msgs_new[k])
      tb_error($sformatf("after the drain B returned %0d credits on code %0d for %0d messages", u_mon_ba.credit_returns[k],
                         k, u_mon_ab.msgs_new[k]));
endtask

// register retrain while a replay runs, three times, from either die
task automatic test_replay_retrain();
  int unsigned error_index;
  int restart_index;
  longint unsigned relink;
  longint unsigned worst;
  replay_counts_t counts[NumDies];
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(1, 1, 90, 80, 40, 0);
  repeat (2000) @(posedge clk);
  worst = 0;
  for (int i = 0; i < 3; i++) begin
    corrupt_and_wait(i % 2, error_index, restart_index);
    repeat ($urandom % 12) @(posedge clk);
    reg_write((i == 1) ? DieB : DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
    wait_link_down(DieA, 20000);
    wait_link_up(200000, relink);
    if (relink > worst) worst = relink;
    repeat (2000) @(posedge clk);
  end
  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf("retrains=%0d worst relink=%0d replays A>B=%0d B>A=%0d %s %s %s", counts[DieA].retrain,
                      worst, u_mon_ab.restarts, u_mon_ba.restarts, counts_text("A", counts[DieA]),
                      counts_text("B", counts[DieB]), traffic_figures());
  if (counts[DieA].retrain < 3) tb_error($sformatf("die A counted %0d retrains, 3 requested", counts[DieA].retrain));
endtask

// Flits of 15 one-slot messages packed at x4 are replayed at x16 after a retrain. They must be paced so
// that the receiver never gets more than one message a cycle.
task automatic test_replay_widen();
  int unsigned error_index;
  int restart_index;
  longint unsigned relink;
  replay_counts_t counts[NumDies];
  bring_up(1'b0, 0, 1'b0, WIDTH_X4);
  check_link_shape(4);
  traffic(0, 1, 100, 100, 0, 0);
  repeat (3000) @(posedge clk);
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  corrupt_and_wait(0, error_index, restart_index);
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
  wait_link_down(DieA, 20000);
  wait_link_up(200000, relink);
  check_link_shape(16);
  repeat (3000) @(posedge clk);
  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf("relink=%0d replayed flits over the x16 cap=%0d most messages in a replayed flit=%0d %s %s %s",
                      relink, u_mon_ab.wide_replays, u_mon_ab.max_replay_msgs, counts_text("A", counts[DieA]),
                      counts_text("B", counts[DieB]), traffic_figures());
  if (u_mon_ab.wide_replays == 0) tb_error("no flit packed at x4 with more than 4 messages was replayed at x16");
endtask

// Corrupted control flits during training and corrupted idle flits while up cause no nak and no replay.
task automatic test_replay_idle();
  replay_counts_t counts[NumDies];
  longint unsigned start;
  int unsigned prior;
  draw_phy(1'b0, 0, 1'b0);
  for (int d = 0; d < NumDirs; d++) u_phy.corrupt_next(d, int'(FLIT_CONTROL), -1, 2);
  reset_both(16);
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  traffic(1, 1, 10, 100, 30, 0);
  repeat (1000) @(posedge clk);
  for (int i = 0; i < 20; i++) begin
    prior = u_phy.flit_errors[i%2].size();
    u_phy.corrupt_next(i % 2, int'(FLIT_IDLE), -1, 1);
    start = cycle;
    // idle flits are rare under this load, a few thousand cycles apart at times
    while (u_phy.flit_errors[i%2].size() == prior && cycle - start < 20000) @(posedge clk);
    if (u_phy.flit_errors[i%2].size() == prior)
      tb_error($sformatf("%s: no idle flit to corrupt in 20000 cycles", dir_name(i % 2)));
    repeat (100 + $urandom % 200) @(posedge clk);
  end
  drain(20000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf("control flits corrupted A>B=%0d B>A=%0d idle A>B=%0d B>A=%0d %s %s %s",
                      injected(0, FLIT_CONTROL), injected(1, FLIT_CONTROL), injected(0, FLIT_IDLE),
                      injected(1, FLIT_IDLE), counts_text("A", counts[DieA]), counts_text("B", counts[DieB]),
                      traffic_figures());
  for (int d = 0; d < NumDirs; d++) begin
    if (injected(d, FLIT_CONTROL) != 2 || injected(d, FLIT_IDLE) != 10 || injected(d, FLIT_PAYLOAD) != 0)
      tb_error($sformatf("%s: %0d control and %0d idle flits corrupted, 2 and 10 intended", dir_name(d),
                         injected(d, FLIT_CONTROL), injected(d, FLIT_IDLE)));
    if (counts[1-d].crc != injected_all(d))
      tb_error($sformatf("die %s counted %0d CRC errors for %0d corrupted flits", die_name(1 - d), counts[1-d].crc,
                         injected_all(d)));
    if (counts[d].replay != 0 || counts[d].nak != 0 || counts[d].timeout != 0)
      tb_error($sformatf("die %s: %0d naks, %0d replays and %0d timeouts after idle and control flits were lost",
                         die_name(d), counts[d].nak, counts[d].replay, counts[d].timeout));
  end
  if (u_mon_ab.restarts != 0 || u_mon_ba.restarts != 0 || u_mon_ab.naks != 0 || u_mon_ba.naks != 0)
    tb_error($sformatf("wire: %0d and %0d replays, %0d and %0d nak words", u_mon_ab.restarts, u_mon_ba.restarts,
                       u_mon_ab.naks, u_mon_ba.naks));
endtask

// Every flit B to A is corrupted for a while, so die A gets no ack. It may hold at most 32 unacked flits
// and must fill the rest of the time with idle flits and timeout replays. The default credits of one class
// cover 32 flits of three stream beats.
task automatic test_replay_window();
  logic [7:0] first_unacked;
  int unsigned window;
  int unsigned most;
  int unsigned idle_before;
  int unsigned idle_during;
  int unsigned gaps;
  longint unsigned start;
  replay_counts_t counts[NumDies];
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  reg_write(DieA, RegCrcThresh, 32'h0000_1000);
  g_die[0].u_stream_src.enable = 1;
  g_die[0].u_stream_src.valid_pct = 100;
  g_die[0].u_stream_src.full_keep = 1;
  repeat (2000) @(posedge clk);

  for (int k = 0; k < 3; k++) u_phy.flit_error_kinds[1][k] = 1;
  u_phy.flit_error_every[1] = 1;
  start = cycle;
  while (u_phy.flit_errors[1].size() == 0 && cycle - start < 100) @(posedge clk);
  if (!u_mon_ba.ack_seen) tb_error("wire B>A: no ack prior the errors started");
  first_unacked = ack_next(u_mon_ba.ack_seq_last);
  idle_before = u_mon_ab.kinds[FLIT_IDLE];
  most = 0;
  gaps = 0;
  repeat (4000) begin
    @(posedge clk);
    window = int'(8'(u_mon_ab.new_seq - first_unacked));
    if (window > most) most = window;
    if (u_mon_ab.off_flit != 0) gaps++;
  end
  idle_during = u_mon_ab.kinds[FLIT_IDLE] - idle_before;
  u_phy.flit_error_every[1] = 0;
  repeat (2000) @(posedge clk);
  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf("most unacked=%0d window=%0d idle flits during=%0d timeouts=%0d replayed=%0d %s %s %s", most,
                      ReplayWindowFlits, idle_during, counts[DieA].timeout, u_mon_ab.replayed_flits,
                      counts_text("A", counts[DieA]), counts_text("B", counts[DieB]), traffic_figures());
  if (most != ReplayWindowFlits)
    tb_error($sformatf("die A held up to %0d unacked flits, the window is %0d", most, ReplayWindowFlits));
  if (idle_during < 100) tb_error($sformatf("only %0d idle flits while the window was full", idle_during));
  if (gaps != 0) tb_error($sformatf("lanes A>B carried no flit in %0d cycles", gaps));
  if (counts[DieA].timeout == 0) tb_error("die A counted no replay timeout in 4000 cycles without acks");
endtask

// DIE RESET COUNTS
// The surviving die counts every transfer it accepted before its cold link-up that was not in a payload flit
// acknowledged to it. The last ack to reach it is the later of the last whole flit the reset die sent and
// any nak word it sent after that flit began, and the messages in acknowledged flits are the ones counted on
// its lanes minus those in the flits from that ack on.
localparam int unsigned ChanClass[NumChans] = '{int'(CLS_STREAM), int'(CLS_CREQ), int'(CLS_CSNP), int'(CLS_CRSP)};

int unsigned reset_expect_stream;
int unsigned reset_expect_coh;
int unsigned reset_accepted[NumChans];
int unsigned reset_droppable[NumChans];
int unsigned reset_sent[NumChans];
int unsigned reset_unacked[NumChans];
logic [7:0] reset_ack;
bit reset_ack_valid;
bit reset_snapped;
int unsigned reset_unacked_next;
logic [31:0] reset_cut_header;
int unsigned reset_naks;
int unsigned reset_cut_words;
logic [7:0] reset_new_seq;
bit reset_ack_by_nak;
int unsigned reset_unacked_zero;

task automatic reset_snapshot(input int unsigned die);
  int unsigned peer;
  peer = 1 - die;
  reset_snapped = 0;
  while (rst_n[die]) @(posedge clk);
  for (int c = 0; c < NumChans; c++) begin
    reset_accepted[c] = model.accepted[model.qi(peer, c)];
    reset_droppable[c] = model.accepted_droppable[model.qi(peer, c)];
  end
  repeat (2) @(posedge clk);
  reset_ack = (die == 0) ? u_mon_ab.ack_seq_last : u_mon_ba.ack_seq_last;
  reset_cut_header = (die == 0) ? u_mon_ab.cut_header : u_mon_ba.cut_header;
  reset_cut_words = (die == 0) ? u_mon_ab.cut_words : u_mon_ba.cut_words;
  reset_naks = (die == 0) ? u_mon_ab.nak_log.size() : u_mon_ba.nak_log.size();
  reset_ack_valid = (die == 0) ? u_mon_ab.ack_seen : u_mon_ba.ack_seen;
  reset_ack_by_nak = 0;
  if (die == 0) begin
    foreach (u_mon_ab.nak_log[i])
      if (!reset_ack_valid || u_mon_ab.nak_log[i].at > u_mon_ab.ack_at_last) begin
        reset_ack = u_mon_ab.nak_log[i].seq;
        reset_ack_valid = 1;
        reset_ack_by_nak = 1;
      end
  end else begin
    foreach (u_mon_ba.nak_log[i])
      if (!reset_ack_valid || u_mon_ba.nak_log[i].at > u_mon_ba.ack_at_last) begin
        reset_ack = u_mon_ba.nak_log[i].seq;
        reset_ack_valid = 1;
        reset_ack_by_nak = 1;
      end
  end
  if (peer == 0) begin
    while (u_mon_ab.mode == 3) @(posedge clk);
    for (int c = 0; c < NumChans; c++) begin
      reset_sent[c] = u_mon_ab.msgs_new[ChanClass[c]];
      reset_unacked[c] = reset_ack_valid ? u_mon_ab.unacked_msgs(ack_next(reset_ack), ChanClass[c]) : reset_sent[c];
    end
    reset_unacked_next = u_mon_ab.unacked_msgs(ack_next(reset_ack) + 8'd1, ChanClass[ChStream]);
    reset_unacked_zero = u_mon_ab.unacked_msgs(8'd0, ChanClass[ChStream]);
    reset_new_seq = u_mon_ab.new_seq;
  end else begin
    while (u_mon_ba.mode == 3) @(posedge clk);
    for (int c = 0; c < NumChans; c++) begin
      reset_sent[c] = u_mon_ba.msgs_new[ChanClass[c]];
      reset_unacked[c] = reset_ack_valid ? u_mon_ba.unacked_msgs(ack_next(reset_ack), ChanClass[c]) : reset_sent[c];
    end
    reset_unacked_next = u_mon_ba.unacked_msgs(ack_next(reset_ack) + 8'd1, ChanClass[ChStream]);
    reset_unacked_zero = u_mon_ba.unacked_msgs(8'd0, ChanClass[ChStream]);
    reset_new_seq = u_mon_ba.new_seq;
  end
  reset_snapped = 1;
endtask

function automatic string reset_count_text(input int unsigned die);
  return $sformatf("expected on %s %0d and %0d", die_name(1 - die), reset_expect_stream, reset_expect_coh);
endfunction

task automatic check_reset_drops(input int unsigned die, input logic [31:0] dropped[NumDies],
                                 input logic [31:0] coh_lost[NumDies]);
  int unsigned peer;
  int unsigned old_epoch[NumChans];
  peer = 1 - die;
  if (!reset_snapped) begin
    tb_error("reset counts: the surviving die never left flit mode");
    return;
  end
  for (int c = 0; c < NumChans; c++)
    old_epoch[c] = reset_accepted[c] + model.accepted_droppable[model.qi(peer, c)] - reset_droppable[c];
  reset_expect_stream = old_epoch[ChStream] - (reset_sent[ChStream] - reset_unacked[ChStream]);
  reset_expect_coh = 0;
  for (int c = ChReq; c <= ChRsp; c++) reset_expect_coh += old_epoch[c] - (reset_sent[c] - reset_unacked[c]);
  if (dropped[peer] != reset_expect_stream)
    tb_error($sformatf({"die %s: CNT_DROPPED %0d, expected %0d (%0d beats accepted before its cold link-up, %0d ",
                        "sent in new flits, %0d of them not acknowledged at ack %0d%s, %0d at ack %0d, %0d from ",
                        "sequence 0, next new %0d, %0d accepted when the reset began, header %08h of a flit cut ",
                        "after %0d words, %0d nak words)"},
                       die_name(peer),
                       dropped[peer], reset_expect_stream, old_epoch[ChStream], reset_sent[ChStream],
                       reset_unacked[ChStream], reset_ack, reset_ack_by_nak ? " of a nak word" : "",
                       reset_unacked_next, reset_ack + 8'd1, reset_unacked_zero, reset_new_seq,
                       reset_accepted[ChStream], reset_cut_header, reset_cut_words, reset_naks));
  if (coh_lost[peer] != reset_expect_coh)
    tb_error($sformatf({"die %s: CNT_COH_LOST %0d, expected %0d (accepted before its cold link-up %0d/%0d/%0d, sent in ",
                        "new flits %0d/%0d/%0d, not acknowledged at ack %0d %0d/%0d/%0d, header %08h of a flit cut after ",
                        "%0d words, %0d nak words)"}, die_name(peer), coh_lost[peer], reset_expect_coh, old_epoch[ChReq],
                       old_epoch[ChSnp], old_epoch[ChRsp], reset_sent[ChReq], reset_sent[ChSnp], reset_sent[ChRsp],
                       reset_ack, reset_unacked[ChReq], reset_unacked[ChSnp], reset_unacked[ChRsp], reset_cut_header,
                       reset_cut_words, reset_naks));
  if (dropped[die] != 0 || coh_lost[die] != 0)
    tb_error($sformatf("die %s, which was reset, counted %0d beats and %0d messages dropped", die_name(die),
                       dropped[die], coh_lost[die]));
endtask
