// RESET WITH THE SIDEBAND AHEAD OF THE LANES
// One die is reset under stream, coherence and AXI traffic with a wire of 34 to 40 cycles and the sideband at
// 8 cycles, so the reset die's first training message reaches the survivor well before the last flits it sent.
// The acks in those flits reach the survivor before its cold link-up and count, so the survivor's drop counts
// must follow the acks on the reset die's lanes exactly.
localparam int unsigned OvertakeSidebandDelay = 8;

task automatic test_reset_overtake(input int unsigned die);
  int unsigned peer;
  int unsigned baseline[NumDirs];
  int unsigned axi_baseline[NumDirs];
  logic [31:0] aborted[NumDies];
  logic [31:0] dropped[NumDies];
  logic [31:0] coh_lost[NumDies];
  logic [31:0] late[NumDies];
  logic [31:0] slverr[NumDies];
  longint unsigned relink;
  int unsigned sideband_delay;
  peer = 1 - die;
  // +sb_delay=N runs the same stimulus with a slower sideband, for comparison
  if (!$value$plusargs("sb_delay=%d", sideband_delay)) sideband_delay = OvertakeSidebandDelay;
  draw_phy(1'b1, 0, 1'b0);
  wire_delay = u_phy.longest_wire(34 + $urandom % 7, 16);
  for (int d = 0; d < NumDirs; d++) u_phy.sb_delay[d] = sideband_delay;
  reset_both(16);
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  check_link_shape(16);

  axi_randomize();
  traffic(1, 1, 80, 70, 50, 0);
  axi_enable(1, 1);
  repeat (3000 + $urandom % 500) @(posedge clk);
  traffic(1, 1, 100, 70, 50, 0);
  fork
    reset_snapshot(die);
  join_none
  reset_die(die, 20);
  traffic(1, 1, 80, 70, 50, 0);
  wait_link_down(peer, 20000);
  wait_link_up(200000, relink);

  // traffic resumes
  for (int d = 0; d < NumDirs; d++) begin
    baseline[d] = delivered(d, ChStream) + coh_delivered(d);
    axi_baseline[d] = axi_done(d);
  end
  repeat (4000) @(posedge clk);
  axi_drain(40000);
  drain(20000);
  for (int d = 0; d < NumDirs; d++) begin
    if (delivered(d, ChStream) + coh_delivered(d) < baseline[d] + 500)
      tb_error($sformatf("%s: traffic did not resume after the cold link-up", dir_name(d)));
    if (axi_done(d) < axi_baseline[d] + 50)
      tb_error($sformatf("%s axi: %0d transactions completed after the cold link-up", dir_name(d),
                         axi_done(d) - axi_baseline[d]));
  end
  if (u_mon_ab.first_seq != 0 || u_mon_ba.first_seq != 0)
    tb_error($sformatf("first payload sequence after the cold link-up A>B %0d, B>A %0d, expected 0",
                       u_mon_ab.first_seq, u_mon_ba.first_seq));

  // the counters of the reset table, aborted beats, late beats and the bridge's own counts
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntAborted, aborted[d]);
    reg_read(d, RegCntDropped, dropped[d]);
    reg_read(d, RegCntCohLost, coh_lost[d]);
    reg_read(d, RegCntLate, late[d]);
    reg_read(d, RegCntAxiSlverr, slverr[d]);
    if (aborted[d] != model.aborted[1-d])
      tb_error($sformatf("die %s: aborted counter %0d, %0d abort beats seen on its m_axis", die_name(d),
                         aborted[d], model.aborted[1-d]));
    if (late[d] != 0) tb_error($sformatf("die %s: CNT_LATE %0d without deterministic mode", die_name(d), late[d]));
  end
  if (axi_model.reads_slverr[die] + axi_model.writes_slverr[die] != 0)
    tb_error($sformatf("die %s, which was reset, completed %0d transactions with SLVERR", die_name(die),
                       axi_model.reads_slverr[die] + axi_model.writes_slverr[die]));
  check_reset_drops(die, dropped, coh_lost);
  axi_counter_check();
  health_check(0);
  figures = $sformatf({"die=%s relink=%0d dropped A=%0d B=%0d coh_lost A=%0d B=%0d %s slverr A=%0d B=%0d ",
                       "late A=%0d B=%0d sb_delay=%0d %s %s %s"}, die_name(die), relink, dropped[0], dropped[1],
                      coh_lost[0], coh_lost[1], reset_count_text(die), slverr[0], slverr[1], late[0], late[1],
                      sideband_delay, traffic_figures(), axi_figures(), phy_figures());
endtask
