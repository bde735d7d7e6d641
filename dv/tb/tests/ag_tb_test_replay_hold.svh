// REPLAY START BEHIND A CONTROL FLIT
// Die B is time master. A CTRL.sync write on B and the corruption of a payload flit from A are timed so that
// B decides to nak while its sync flit waits between stamp and launch. Times are those of the wire monitors.
// A sample is held when B's lanes show a control flit starting at or after the nak decision, B's nak word
// for the lost flit after that control flit, and the nak word later after the decision than in any sample
// without a control flit nearby.
localparam int unsigned HoldSamples = 48;
localparam int unsigned HoldCalibrations = 8;

typedef struct {
  int wait_cycles;                             // nak decision to nak word
  int tx;                                      // nak decision to first resent word
  bit behind;                                  // control flit between decision and nak word
  bit free;                                    // no control flit near the nak word
} hold_sample_t;

// first good control flit on B's lanes starting at or after a cycle, -1 if none
function automatic longint control_start_b(input longint unsigned after);
  foreach (u_mon_ba.start_log[i])
    if (u_mon_ba.start_log[i].at >= after && u_mon_ba.start_kind[i] == int'(FLIT_CONTROL))
      return longint'(u_mon_ba.start_log[i].at);
  return -1;
endfunction

// first nak word on B's lanes for a sequence at or after a cycle, -1 if none
function automatic longint nak_word_b(input longint unsigned after, input logic [SeqW-1:0] seq);
  foreach (u_mon_ba.nak_log[i])
    if (u_mon_ba.nak_log[i].at >= after && u_mon_ba.nak_log[i].seq == seq) return longint'(u_mon_ba.nak_log[i].at);
  return -1;
endfunction

// cycles from the call of a CTRL.sync write on B to the first word of its sync flit on B's lanes
task automatic sync_latency(input logic [31:0] sync_value, output int lat_min, output int lat_max);
  longint unsigned called;
  longint launch;
  lat_min = 1000;
  lat_max = 0;
  for (int k = 0; k < HoldCalibrations; k++) begin
    @(negedge clk);
    called = u_mon_ba.now;
    reg_write(DieB, RegCtrl, sync_value);
    repeat (100) @(posedge clk);
    launch = control_start_b(called);
    if (launch < 0) begin
      tb_error("CTRL.sync on die B: no control flit on its lanes within 100 cycles");
      continue;
    end
    if (int'(launch - longint'(called)) < lat_min) lat_min = int'(launch - longint'(called));
    if (int'(launch - longint'(called)) > lat_max) lat_max = int'(launch - longint'(called));
    repeat (100 + $urandom % 100) @(posedge clk);
  end
endtask

task automatic test_replay_start_hold(input width_e max_width, input int unsigned delay);
  logic [31:0] master_value;
  logic [31:0] sync_value;
  replay_counts_t counts[NumDies];
  hold_sample_t samples[$];
  hold_sample_t sample;
  int lat_min;
  int lat_max;
  int flit_time;
  int one_way;
  int decision_after;                          // first word of the revealing flit to the nak decision
  int offset;
  int lead;
  int unsigned prior;
  int unsigned logged;
  int unsigned error_index;
  int restart_index;
  longint unsigned reveal_at;
  longint decision;
  longint control_at;
  longint nak_at;
  int unsigned controls_before;
  int unsigned held;
  int unsigned behind;
  int unsigned free;
  int free_wait;
  int held_wait;
  int held_tx;

  start_worst_loop = 0;
  start_worst_tx = 0;
  start_samples = 0;
  // even skew both ways keeps the slave's sync step at zero, so its counter still counts by one
  bring_up_wire(max_width, delay, 0, 1'b1);
  check_link_shape(width_lanes(max_width));
  master_value = CtrlReset;
  master_value[CtrlTimeMaster] = 1'b1;
  sync_value = master_value;
  sync_value[CtrlSync] = 1'b1;
  reg_write(DieB, RegCtrl, master_value);
  // every corrupted flit goes to B, more than the default CRC trigger allows in one window
  reg_write(DieB, RegCrcThresh, 32'h0000_1000);

  // status reads on B would delay the sync writes
  poll_hold[DieB] = 1;
  while (apb_busy(DieB) || poll_reading[DieB]) @(posedge clk);
  traffic(1, 0, 100, 100, 0, 1);
  repeat (1500) @(posedge clk);
  controls_before = u_mon_ba.kinds[FLIT_CONTROL];
  sync_latency(sync_value, lat_min, lat_max);
  if (u_mon_ba.kinds[FLIT_CONTROL] - controls_before < HoldCalibrations)
    tb_error($sformatf("%0d control flits on B's lanes for %0d CTRL.sync writes", u_mon_ba.kinds[FLIT_CONTROL] -
                       controls_before, HoldCalibrations));

  // The corrupted flit is the first payload flit after arming, on average half a flit time later, and the
  // flit after it reveals the gap. The offset walks the sync launch across the decision cycle.
  flit_time = int'(flit_cycles(max_width));
  one_way = int'(rtt[0][31:16]);
  decision_after = one_way + flit_time + 2;
  for (int i = 0; i < HoldSamples; i++) begin
    offset = (i % (flit_time + 6)) - 3;
    lead = flit_time / 2 + flit_time + decision_after + offset - (lat_min + lat_max) / 2;
    prior = u_phy.flit_errors[0].size();
    logged = u_mon_ab.restart_log.size();
    @(negedge clk);
    if (lead >= 0) begin
      fork
        u_phy.corrupt_next(0, int'(FLIT_PAYLOAD), -1, 1);
        begin
          repeat (lead) @(negedge clk);
          reg_write(DieB, RegCtrl, sync_value);
        end
      join
    end else begin
      fork
        reg_write(DieB, RegCtrl, sync_value);
        begin
          repeat (-lead) @(negedge clk);
          u_phy.corrupt_next(0, int'(FLIT_PAYLOAD), -1, 1);
        end
      join
    end
    wait_replay(0, prior, logged, error_index, restart_index);
    if (restart_index < 0) continue;
    repeat (50) @(posedge clk);
    if (!replay_start_check(0, max_width, error_index, restart_index, reveal_at, sample.tx)) continue;

    decision = longint'(reveal_at) + longint'(decision_after);
    nak_at = nak_word_b(u_phy.flit_errors[0][error_index].at, 8'(u_phy.flit_errors[0][error_index].seq));
    control_at = control_start_b(longint'(decision));
    if (nak_at < 0) begin
      tb_error($sformatf("wire B>A: no nak word for lost flit %0d", u_phy.flit_errors[0][error_index].seq));
      continue;
    end
    sample.wait_cycles = int'(nak_at - decision);
    sample.behind = control_at >= 0 && control_at < nak_at;
    sample.free = control_at < 0 || control_at > nak_at + longint'(2 * flit_time);
    samples.push_back(sample);
    if (verbose)
      $display("hold sample %0d: offset %0d lead %0d decision %0d control %0d nak word %0d resent after %0d", i,
               offset, lead, decision, control_at, nak_at, sample.tx);
    repeat (300 + $urandom % 200) @(posedge clk);
  end
  poll_hold[DieB] = 0;

  // a nak word behind a control flit must leave later than any nak word that had the lanes to itself
  free = 0;
  free_wait = 0;
  foreach (samples[i])
    if (samples[i].free) begin
      free++;
      if (samples[i].wait_cycles > free_wait) free_wait = samples[i].wait_cycles;
    end
  held = 0;
  behind = 0;
  held_wait = 0;
  held_tx = 0;
  foreach (samples[i])
    if (samples[i].behind) begin
      behind++;
      if (samples[i].wait_cycles > free_wait) begin
        held++;
        if (samples[i].wait_cycles > held_wait) held_wait = samples[i].wait_cycles;
        if (samples[i].tx > held_tx) held_tx = samples[i].tx;
      end
    end

  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  health_check(0);
  figures = $sformatf({"width=x%0d wire=%0d rtt=%0d bound=%0d worst nak-to-resent-word held=%0d all=%0d ",
                       "held=%0d behind a control flit=%0d free=%0d of %0d, decision to nak word held up to %0d ",
                       "free up to %0d, sync write to launch %0d to %0d %s %s %s"}, width_lanes(max_width), delay + 1,
                      rtt[0][15:0], int'(rtt[0][15:0]) + ReplayStartMargin, held_tx, start_worst_tx, held, behind,
                      free, start_samples, held_wait, free_wait, lat_min, lat_max, counts_text("A", counts[DieA]),
                      counts_text("B", counts[DieB]), traffic_figures());
  if (start_samples < HoldSamples - 4)
    tb_error($sformatf("only %0d of %0d replay start samples", start_samples, HoldSamples));
  if (free == 0) tb_error("no sample without a control flit near the nak word, so no hold can be shown");
  if (held == 0) tb_error("no nak word of die B was held behind one of its control flits");
endtask
