// AM_INTERVAL LOWERED WHILE DISABLED
// Both dies come up at the reset AM_INTERVAL, CTRL.link_en is cleared on both, AM_INTERVAL is lowered on both
// a chosen number of cycles later and link_en is set again. The receive lanes may still take the peer's last
// words when the write lands. No bit is flipped, so CNT_CRC and every CNT_MARKERp of both dies must read zero
// once the link is up again, and again after many marker intervals at the new value.
localparam int unsigned DrainInterval = 128;
localparam int unsigned DrainQuiet = 512;      // cycles since the last marker on both wires at the clear
localparam int unsigned DrainIntervalsAfter = 20;

// one error per die, naming every counter that is not zero
task automatic marker_drain_check(input string what);
  logic [31:0] value;
  string wrong;
  int unsigned total;
  for (int d = 0; d < NumDies; d++) begin
    wrong = "";
    total = 0;
    reg_read(d, RegCntCrc, value);
    if (value != 0) wrong = $sformatf(" CNT_CRC=%0d", value);
    for (int p = 0; p < NumLanes; p++) begin
      reg_read(d, RegCntMarker0 + 12'(4 * p), value);
      total += value;
      if (value != 0) wrong = {wrong, $sformatf(" CNT_MARKER%0d=%0d", p, value)};
    end
    if (wrong != "")
      tb_error($sformatf("die %s, %s: %0d marker errors without a bit error,%s", die_name(d), what, total, wrong));
  end
endtask

// Every case starts from a reset of both dies. Status polls are held across it, because a read running into
// the reset would delay the first access after the release.
task automatic marker_drain_bring_up(input int unsigned delay);
  for (int d = 0; d < NumDies; d++) begin
    poll_hold[d] = 1;
    while (apb_busy(d) || poll_reading[d]) @(posedge clk);
  end
  @(posedge clk);
  for (int d = 0; d < NumDies; d++) rst_n[d] <= 1'b0;
  @(negedge clk);
  for (int d = 0; d < NumDies; d++) begin
    model.die_reset(d, cycle);
    status_fresh[d] = 0;
    was_up[d] = 0;
  end

  draw_phy(1'b0, 0, 1'b0);
  wire_delay = delay;
  for (int d = 0; d < NumDirs; d++) u_phy.wire_delay[d] = delay;
  reset_both(16);
  for (int d = 0; d < NumDies; d++) poll_hold[d] = 0;
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
endtask

task automatic marker_drain_case(input int unsigned delay, input int unsigned write_after);
  longint unsigned relink;
  logic [31:0] value;
  string what;
  what = $sformatf("wire %0d, write %0d cycles after the clear of link_en, AM_INTERVAL %0d", delay, write_after,
                   DrainInterval);
  marker_drain_bring_up(delay);
  check_link_shape(16);

  // Status reads would shift the writes. The lowered missing-marker limit, 2 x 128 cycles, must lie below the
  // time since the last marker at the write, or the write cannot show its effect.
  for (int d = 0; d < NumDies; d++) begin
    poll_hold[d] = 1;
    while (apb_busy(d) || poll_reading[d]) @(posedge clk);
  end
  while (u_mon_ab.since_marker < DrainQuiet || u_mon_ba.since_marker < DrainQuiet) @(posedge clk);
  fork
    reg_write(DieA, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
    reg_write(DieB, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  join
  repeat (write_after) @(posedge clk);
  fork
    reg_write(DieA, RegAmInterval, 32'(DrainInterval));
    reg_write(DieB, RegAmInterval, 32'(DrainInterval));
  join
  fork
    reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
    reg_write(DieB, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  join
  for (int d = 0; d < NumDies; d++) poll_hold[d] = 0;

  wait_link_up(200000, relink);
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegAmInterval, value);
    if (value != 32'(DrainInterval))
      tb_error($sformatf("die %s: AM_INTERVAL reads %0d after the write of %0d", die_name(d), value, DrainInterval));
  end
  marker_drain_check($sformatf("%s, at the link-up", what));
  repeat (DrainIntervalsAfter * DrainInterval) @(posedge clk);
  marker_drain_check($sformatf("%s, %0d marker intervals later", what, DrainIntervalsAfter));
  health_check(0);
  if (figures != "") figures = {figures, " "};
  figures = {figures, $sformatf("wire=%0d write=%0d relink=%0d", delay, write_after, relink)};
endtask
