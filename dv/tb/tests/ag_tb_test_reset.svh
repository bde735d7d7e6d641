// reset of one die under traffic
task automatic test_die_reset(input int unsigned die);
  int unsigned peer;
  int unsigned baseline[NumDirs];
  logic [31:0] aborted[NumDies];
  logic [31:0] dropped[NumDies];
  logic [31:0] coh_lost[NumDies];
  longint unsigned relink;
  peer = 1 - die;
  bring_up(1'b1, 2, 1'b1, WIDTH_X16);
  traffic(1, 1, 80, 70, 50, 0);
  repeat (3000 + $urandom % 500) @(posedge clk);
  fork
    reset_snapshot(die);
  join_none
  reset_die(die, 20 + $urandom % 20);
  wait_link_down(peer, 20000);
  wait_link_up(200000, relink);
  for (int d = 0; d < NumDirs; d++) baseline[d] = delivered(d, ChStream) + coh_delivered(d);
  repeat (4000) @(posedge clk);
  drain(20000);
  for (int d = 0; d < NumDirs; d++)
    if (delivered(d, ChStream) + coh_delivered(d) < baseline[d] + 500)
      tb_error($sformatf("%s: traffic did not resume after the cold link-up", dir_name(d)));
  if (u_mon_ab.first_seq != 0 || u_mon_ba.first_seq != 0)
    tb_error($sformatf("first payload sequence after the cold link-up A>B %0d, B>A %0d, expected 0",
                       u_mon_ab.first_seq, u_mon_ba.first_seq));
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntAborted, aborted[d]);
    reg_read(d, RegCntDropped, dropped[d]);
    reg_read(d, RegCntCohLost, coh_lost[d]);
    if (aborted[d] != model.aborted[1-d])
      tb_error($sformatf("die %s: aborted counter %0d, %0d abort beats seen on its m_axis", die_name(d),
                         aborted[d], model.aborted[1-d]));
  end
  check_reset_drops(die, dropped, coh_lost);
  health_check(0);
  figures = $sformatf("die=%s relink=%0d dropped A=%0d B=%0d coh_lost A=%0d B=%0d %s %s %s", die_name(die), relink,
                      dropped[0], dropped[1], coh_lost[0], coh_lost[1], reset_count_text(die), traffic_figures(),
                      phy_figures());
endtask

// Warm retrain on register request. Every transfer is delivered once and in order, and the first payload
// flit after the link-up is the oldest one the peer had not accepted, at most the replay window back.
task automatic test_retrain();
  int unsigned sessions;
  logic [31:0] value;
  longint unsigned relink;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(1, 1, 80, 70, 50, 0);
  repeat (3000) @(posedge clk);
  sessions = u_mon_ab.sessions;
  model.warm_retrain(cycle);
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b1));
  wait_link_down(DieA, 20000);
  wait_link_up(200000, relink);
  repeat (4000) @(posedge clk);
  drain(20000);
  reg_read(DieA, RegCntRetrain, value);
  if (value == 0) tb_error("retrain counter of die A is zero");
  if (u_mon_ab.sessions == sessions) tb_error("wire A>B: no new flit-mode start after the retrain");
  for (int d = 0; d < NumDirs; d++)
    for (int c = 0; c < NumChans; c++)
      if (model.total(d, c, 2) != 0)
        tb_error($sformatf("%s %s: %0d transfers lost at the retrain", dir_name(d), chan_name(c), model.total(d, c, 2)));
  if (u_mon_ab.prev_next_seq >= 0 && u_mon_ab.first_seq >= 0 &&
      (u_mon_ab.prev_next_seq - u_mon_ab.first_seq + 256) % 256 > 32)
    tb_error($sformatf("wire A>B: first payload sequence %0d after a warm retrain, %0d was next before it%s",
                       u_mon_ab.first_seq, u_mon_ab.prev_next_seq,
                       u_mon_ab.prev_exit_cut ? " and one flit was cut" : ""));
  health_check(0);
  figures = $sformatf("relink=%0d retrains=%0d first_seq_after=%0d next_before=%0d cut_at_exit=%0b %s %s", relink,
                      value, u_mon_ab.first_seq, u_mon_ab.prev_next_seq, u_mon_ab.prev_exit_cut, traffic_figures(),
                      wire_figures());
endtask

// sideband loss during training
task automatic test_sideband_loss();
  logic [31:0] fails;
  draw_phy(1'b0, 0, 1'b0);
  for (int d = 0; d < NumDirs; d++) u_phy.sb_drop_ppm[d] = 300000;
  reset_both(16);
  poll_en = 1;
  wait_link_up(400000, linkup_cycles);
  for (int d = 0; d < NumDirs; d++) u_phy.sb_drop_ppm[d] = 0;
  traffic(1, 1, 80, 70, 50, 0);
  repeat (4000) @(posedge clk);
  drain(20000);
  reg_read(DieA, RegCntTrainFail, fails);
  health_check(0);
  figures = $sformatf("linkup=%0d sb_sent=%0d sb_dropped=%0d train_fails_A=%0d %s", linkup_cycles,
                      u_phy.sb_sent[0] + u_phy.sb_sent[1], u_phy.sb_dropped[0] + u_phy.sb_dropped[1], fails,
                      traffic_figures());
endtask

// lost link-up messages at the cold link-up after a reset of die B
task automatic test_linkup_loss();
  logic [31:0] fails_a;
  logic [31:0] fails_b;
  longint unsigned relink;
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  traffic(1, 1, 80, 70, 50, 0);
  repeat (2000) @(posedge clk);
  u_phy.sb_drop_op[0] = SB_LINKUP;
  u_phy.sb_drop_left[0] = -1;
  reset_die(DieB, 20);
  wait_link_down(DieA, 20000);
  // drop die A's link-up messages until a training step has failed
  fails_a = 0;
  fails_b = 0;
  while (fails_a == 0 && fails_b == 0) begin
    repeat (200) @(posedge clk);
    reg_read(DieA, RegCntTrainFail, fails_a);
    reg_read(DieB, RegCntTrainFail, fails_b);
  end
  u_phy.sb_drop_left[0] = 0;
  wait_link_up(400000, relink);
  repeat (4000) @(posedge clk);
  drain(20000);
  if (u_mon_ab.first_seq != 0 || u_mon_ba.first_seq != 0)
    tb_error($sformatf("first payload sequence after the link-up A>B %0d, B>A %0d, both must start cold at 0",
                       u_mon_ab.first_seq, u_mon_ba.first_seq));
  health_check(0);
  figures = $sformatf("relink=%0d linkup_msgs_dropped=%0d train_fails A=%0d B=%0d %s", relink,
                      u_phy.sb_dropped_op[0][SB_LINKUP], fails_a, fails_b, traffic_figures());
endtask

