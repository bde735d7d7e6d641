// the same bit error rate on every lane in both directions
task automatic lane_errors(input int unsigned ppm);
  for (int d = 0; d < NumDirs; d++)
    for (int p = 0; p < NumLanes; p++) u_phy.error_ppm[d][p] = ppm;
endtask

// Random bit errors on every lane while stream and coherence traffic runs both ways. Replay must deliver every
// transfer once and in order, and a die must replay whenever its peer dropped a flit.
task automatic test_replay_ber(input width_e max_width);
  logic [31:0] naks[NumDies];
  logic [31:0] replays[NumDies];
  logic [31:0] crcs[NumDies];
  logic [31:0] timeouts[NumDies];
  int unsigned ppm;
  if (!$value$plusargs("ber_ppm=%d", ppm)) ppm = 100;
  bring_up(1'b0, 0, 1'b0, max_width);
  traffic(1, 1, 80, 70, 50, 0);
  repeat (500) @(posedge clk);
  // a few hundred corrupted flits in each direction
  lane_errors(ppm);
  repeat (12000) @(posedge clk);
  lane_errors(0);
  repeat (2000) @(posedge clk);
  drain(20000);
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntNak, naks[d]);
    reg_read(d, RegCntReplay, replays[d]);
    reg_read(d, RegCntCrc, crcs[d]);
    reg_read(d, RegCntTimeout, timeouts[d]);
  end
  // a payload flit lost on the way to one die makes it nak and the other replay
  if (naks[0] + naks[1] == 0) tb_error("no nak word was sent, so replay was not exercised");
  for (int d = 0; d < NumDies; d++)
    if (naks[d] != 0 && replays[1-d] == 0)
      tb_error($sformatf("die %s sent %0d nak words, but die %s never replayed", die_name(d), naks[d],
                         die_name(1 - d)));
  health_check(0);
  figures = $sformatf("bit_errors=%0d crc A=%0d B=%0d nak A=%0d B=%0d replay A=%0d B=%0d timeout A=%0d B=%0d %s %s",
                      u_phy.bit_errors[0] + u_phy.bit_errors[1], crcs[0], crcs[1],
                      naks[0], naks[1], replays[0], replays[1], timeouts[0], timeouts[1], traffic_figures(),
                      wire_figures());
endtask

// AXI THROUGH REPLAY
// Random AXI traffic both ways beside the stream and coherence ports while bit errors corrupt flits in both
// directions. Every read and write must complete OKAY with its data, as the AXI model checks.
task automatic test_replay_axi();
  logic [31:0] naks[NumDies];
  logic [31:0] replays[NumDies];
  bring_up(1'b0, 0, 1'b0, WIDTH_X16);
  axi_randomize();
  traffic(1, 1, 60, 70, 50, 0);
  axi_enable(1, 1);
  repeat (500) @(posedge clk);
  lane_errors(50);
  repeat (10000) @(posedge clk);
  lane_errors(0);
  axi_drain(40000);
  drain(20000);
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntNak, naks[d]);
    reg_read(d, RegCntReplay, replays[d]);
  end
  if (replays[0] == 0 || replays[1] == 0)
    tb_error($sformatf("replays A=%0d B=%0d, both directions must replay", replays[0], replays[1]));
  for (int d = 0; d < NumDirs; d++)
    if (axi_done(d) < 200) tb_error($sformatf("%s axi: only %0d transactions completed", dir_name(d), axi_done(d)));
  axi_counter_check();
  health_check(0);
  figures = $sformatf("bit_errors=%0d nak A=%0d B=%0d replay A=%0d B=%0d %s %s",
                      u_phy.bit_errors[0] + u_phy.bit_errors[1], naks[0], naks[1], replays[0], replays[1],
                      axi_figures(), traffic_figures());
endtask
