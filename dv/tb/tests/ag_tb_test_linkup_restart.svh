// LINK-UP RESTART
localparam int unsigned RestartWireAB = 12;
localparam int unsigned RestartWireBA = 17;
localparam int unsigned RestartRetrains = 8;
localparam int unsigned RestartKills = 6;
localparam int unsigned RestartSbShort = 8;
localparam int unsigned RestartSbLong = 40;

// The die whose sideband brings the peer's link-up messages sooner links up first.
task automatic restart_sideband(input int unsigned first_up);
  u_phy.sb_delay[1-first_up] = RestartSbShort;
  u_phy.sb_delay[first_up] = RestartSbLong;
endtask

// nak words and nak headers of a die without a corrupted payload flit towards it since its last link-up
function automatic int unsigned restart_naks_unprovoked(input int unsigned die, output string first);
  longint unsigned lost_at[$];
  foreach (u_phy.flit_errors[1-die][i])
    if (u_phy.flit_errors[1-die][i].kind == int'(FLIT_PAYLOAD)) lost_at.push_back(u_phy.flit_errors[1-die][i].at);
  if (die == DieA) return u_mon_ab.naks_unprovoked(lost_at, first);
  return u_mon_ba.naks_unprovoked(lost_at, first);
endfunction

task automatic restart_nak_check(input string stage);
  string first;
  int unsigned count;
  for (int d = 0; d < NumDies; d++) begin
    count = restart_naks_unprovoked(d, first);
    if (count != 0)
      tb_error($sformatf("after %s: die %s sent %0d naks with no payload flit lost towards it since its link-up, %s",
                         stage, die_name(d), count, {"first ", first}));
  end
endtask

// Warm link-ups with payload flits unacked, first from register retrains under a load of 0.8, then from a
// lane A to B that dies around the resend after a lost flit, so that die B retrains on CRC errors and die A
// follows while it may still be resending. The wire monitors check the restart at every warm link-up. Only
// flits A to B are corrupted, so die A never naks and every nak of die B follows a corruption after its
// last link-up.
task automatic test_linkup_restart(input width_e max_width);
  int unsigned lanes;
  int unsigned lane;
  int unsigned pick;
  int unsigned naks_before;
  int unsigned warm_ab;
  int unsigned warm_ba;
  int unsigned restarts_ab;
  int unsigned restarts_ba;
  int unsigned resending;
  int unsigned error_index;
  longint unsigned relink;
  longint unsigned worst;
  longint unsigned start;
  logic [31:0] nak[NumDies];
  replay_counts_t counts[NumDies];
  lanes = width_lanes(max_width);

  draw_phy(1'b0, 0, 1'b0);
  u_phy.wire_delay[0] = RestartWireAB;
  u_phy.wire_delay[1] = RestartWireBA;
  wire_delay = RestartWireAB;
  reset_both(16);
  if (max_width != WIDTH_X16) begin
    reg_write(DieA, RegCtrl, ctrl_value(1'b0, max_width, 1'b0));
    reg_write(DieA, RegCtrl, ctrl_value(1'b1, max_width, 1'b0));
  end
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  if (u_mon_ab.session_width != lanes)
    tb_error($sformatf("link up at x%0d, x%0d asked", u_mon_ab.session_width, lanes));
  axi_randomize();
  axi_enable(1, 1);
  traffic(1, 1, 80, 80, 50, 0);
  repeat (2000) @(posedge clk);

  // register retrains under load
  worst = 0;
  for (int i = 0; i < RestartRetrains; i++) begin
    restart_sideband((i % 4 < 2) ? DieA : DieB);
    repeat (1500 + $urandom % 500) @(posedge clk);
    model.warm_retrain(cycle);
    reg_write((i % 2 == 0) ? DieA : DieB, RegCtrl, ctrl_value(1'b1, max_width, 1'b1));
    wait_link_down((i % 2 == 0) ? DieB : DieA, 20000);
    wait_link_up(200000, relink);
    if (relink > worst) worst = relink;
  end
  repeat (2000) @(posedge clk);
  warm_ab = u_mon_ab.warm_linkups;
  warm_ba = u_mon_ba.warm_linkups;
  restarts_ab = u_mon_ab.warm_restarts;
  restarts_ba = u_mon_ba.warm_restarts;
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntNak, nak[d]);
    if (nak[d] != 0)
      tb_error($sformatf("after the register retrains: die %s CNT_NAK %0d with no flit corrupted", die_name(d),
                         nak[d]));
  end
  if (u_mon_ab.naks + u_mon_ba.naks + u_mon_ab.nak_headers + u_mon_ba.nak_headers != 0)
    tb_error($sformatf("after the register retrains: nak words A>B %0d B>A %0d, nak headers A>B %0d B>A %0d",
                       u_mon_ab.naks, u_mon_ba.naks, u_mon_ab.nak_headers, u_mon_ba.nak_headers));
  if (warm_ab < RestartRetrains || warm_ba < RestartRetrains)
    tb_error($sformatf("the restart rule judged %0d and %0d warm link-ups of %0d", warm_ab, warm_ba, RestartRetrains));
  if (restarts_ab == 0 || restarts_ba == 0)
    tb_error($sformatf("warm link-ups with a restart A>B %0d B>A %0d, no payload flit was unacked at a drop",
                       restarts_ab, restarts_ba));

  // a lane A to B dies around a nak replay
  traffic(1, 1, 90, 80, 40, 0);
  restart_sideband(DieB);
  resending = 0;
  for (int i = 0; i < RestartKills; i++) begin
    repeat (1500 + $urandom % 500) @(posedge clk);
    naks_before = u_mon_ba.naks;
    error_index = u_phy.flit_errors[0].size();
    u_phy.corrupt_next(0, int'(FLIT_PAYLOAD), -1, 1);
    start = cycle;
    while (u_mon_ba.naks == naks_before && cycle - start < 5000) @(posedge clk);
    if (u_mon_ba.naks == naks_before) begin
      tb_error($sformatf("round %0d: no nak word from die B within 5000 cycles", i));
      break;
    end
    repeat (6 * i) @(posedge clk);
    pick = $urandom % lanes;
    lane = 0;
    for (int p = 0; p < NumLanes; p++)
      if (u_mon_ab.session_lanes[p]) begin
        if (pick == 0) begin
          lane = p;
          break;
        end
        pick--;
      end
    model.warm_retrain(cycle);
    u_phy.dead[0][lane] = 1'b1;
    start = cycle;
    while (u_mon_ab.mode == 3 && cycle - start < 20000) @(posedge clk);
    if (!u_mon_ab.last_new) resending++;
    wait_link_down(DieB, 20000);
    wait_link_up(200000, relink);
    if (relink > worst) worst = relink;
    if (u_mon_ab.session_width != lanes)
      tb_error($sformatf("round %0d: x%0d after lane %0d died, x%0d expected", i, u_mon_ab.session_width, lane, lanes));
    u_phy.dead[0][lane] = 1'b0;
    if (u_phy.flit_errors[0].size() != error_index + 1)
      tb_error($sformatf("round %0d: %0d payload flits corrupted, one asked", i,
                         u_phy.flit_errors[0].size() - error_index));
  end
  repeat (2000) @(posedge clk);

  axi_drain(40000);
  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  restart_nak_check("the lane kills");
  if (counts[DieA].nak != 0)
    tb_error($sformatf("die A CNT_NAK %0d, no flit was corrupted towards it", counts[DieA].nak));
  if (counts[DieB].nak < RestartKills)
    tb_error($sformatf("die B CNT_NAK %0d for %0d lost payload flits", counts[DieB].nak, RestartKills));
  if (resending == 0) tb_error("die A never left its lanes while resending");
  if (u_mon_ab.warm_linkups < warm_ab + RestartKills || u_mon_ba.warm_linkups < warm_ba + RestartKills)
    tb_error($sformatf("the restart rule judged %0d and %0d warm link-ups after the lane kills, %0d expected",
                       u_mon_ab.warm_linkups - warm_ab, u_mon_ba.warm_linkups - warm_ba, RestartKills));
  axi_counter_check();
  health_check(0);
  figures = $sformatf({"width=x%0d warm link-ups A>B=%0d B>A=%0d with a restart A>B=%0d B>A=%0d ",
                       "exits while resending=%0d/%0d worst relink=%0d %s %s %s %s"}, lanes, u_mon_ab.warm_linkups,
                      u_mon_ba.warm_linkups, u_mon_ab.warm_restarts, u_mon_ba.warm_restarts, resending, RestartKills,
                      worst, counts_text("A", counts[DieA]), counts_text("B", counts[DieB]), traffic_figures(),
                      axi_figures());
endtask
