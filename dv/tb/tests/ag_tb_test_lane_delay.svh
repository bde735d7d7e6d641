// LANE DELAY
// Skews that differ by direction but hold back the latest active lane by the same whole cycles, so the
// PHY delay is equal both ways. Returns that delay from lane_tx_o to lane_rx_i.
function automatic int unsigned lane_delay_draw(input int unsigned lanes, input int unsigned words);
  int unsigned active[$];
  int unsigned late;
  active.delete();
  for (int p = 0; p < NumLanes; p++) if (!dead_mask[p] && active.size() < lanes) active.push_back(p);
  for (int d = 0; d < NumDirs; d++) begin
    for (int p = 0; p < NumLanes; p++) u_phy.skew[d][p] = (words == 0) ? 0 : $urandom % (LaneW * words + 1);

    // a word boundary exactly on half the draws, somewhere inside the last word otherwise
    late = active[$urandom % active.size()];
    if (words != 0) u_phy.skew[d][late] = ($urandom % 2 == 0) ? LaneW * words :
                                          LaneW * (words - 1) + 1 + $urandom % (LaneW - 1);
  end
  return wire_delay + words;
endfunction

// Both dies held in reset while the PHY is drawn again. Status polls are held first, because a read
// running into the reset would delay the first access after the release.
task automatic lane_delay_reset(input width_e width, input int unsigned round, output int unsigned phy_delay);
  int unsigned words;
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

  draw_phy(1'b1, NumLanes - width_lanes(width), round != 0);
  if (round == 0) begin
    reversed = 1'b1;
    for (int d = 0; d < NumDirs; d++) u_phy.reverse[d] = 1'b1;
  end
  words = (round + $urandom % 4) % 4;
  phy_delay = lane_delay_draw(width_lanes(width), words);

  reset_both(16);
  for (int d = 0; d < NumDies; d++) poll_hold[d] = 0;
endtask

// both counters sampled in the same cycle must match exactly
task automatic lane_delay_time_check(input string when);
  longint unsigned gap;
  for (int k = 0; k < 6; k++) begin
    @(posedge clk);
    gap = unit_time_gap();
    if (gap != 0) begin
      tb_error($sformatf("time counters %0d cycles apart %s", gap, when));
      break;
    end
    repeat (50 + $urandom % 200) @(posedge clk);
  end
endtask

// Three link-ups with reversal and dead lanes, each with a new wire and skew draw. The one-way delay in RTT
// must be the same on both dies, the lane round trip even and its half a fixed offset above the PHY delay.
task automatic test_lane_delay(input width_e width);
  logic [31:0] value;
  logic [31:0] ctrl_master;
  int unsigned lanes;
  int unsigned phy_delay;
  int lane_rtt[NumDies];
  int offset;
  int first_offset;
  string seen;
  lanes = width_lanes(width);
  first_offset = -1;
  seen = "";
  for (int round = 0; round < 3; round++) begin
    // die A is the time master, and the counters start apart
    check_ports = 0;
    lane_delay_reset(width, round, phy_delay);
    reset_die(DieB, 100 + $urandom % 1000);
    ctrl_master = ctrl_value(1'b1, width, 1'b0);
    ctrl_master[CtrlTimeMaster] = 1'b1;
    // the link trains from reset, so it is stopped before the width is lowered
    for (int d = 0; d < NumDies; d++) reg_write(d, RegCtrl, ctrl_value(1'b0, width, 1'b0));
    reg_write(DieA, RegCtrl, ctrl_master);
    reg_write(DieB, RegCtrl, ctrl_value(1'b1, width, 1'b0));
    poll_en = 1;
    wait_link_up(200000, linkup_cycles);
    check_link_shape(lanes);
    unit_wait_synced(DieA, 20000, "on the master after link-up");
    unit_wait_synced(DieB, 20000, "on the slave after link-up");
    check_ports = 1;

    for (int d = 0; d < NumDies; d++) begin
      reg_read(d, RegRtt, value);
      rtt[d] = value;
      lane_rtt[d] = int'(value[15:0]) - 2 * (64 / int'(lanes) + 2);
    end
    if (rtt[DieA][31:16] != rtt[DieB][31:16])
      tb_error($sformatf("round %0d: one-way delay %0d on die A and %0d on die B", round, rtt[DieA][31:16],
                         rtt[DieB][31:16]));
    if (lane_rtt[DieA] % 2 != 0)
      tb_error($sformatf("round %0d: lane round trip %0d is odd with a PHY delay of %0d both ways", round,
                         lane_rtt[DieA], phy_delay));
    offset = lane_rtt[DieA] / 2 - int'(phy_delay);
    if (first_offset < 0) first_offset = offset;
    else if (offset != first_offset)
      tb_error($sformatf("round %0d: one-way delay %0d is %0d above the PHY delay %0d, earlier rounds %0d", round,
                         lane_rtt[DieA] / 2, offset, phy_delay, first_offset));
    lane_delay_time_check($sformatf("in round %0d", round));
    seen = {seen, $sformatf(" [wire=%0d phy=%0d reversed=%0b dead=%05h lane_rtt=%0d]", wire_delay, phy_delay,
                            reversed, dead_mask, lane_rtt[DieA])};
  end
  health_check(0);
  figures = $sformatf("x%0d offset=%0d%s", lanes, first_offset, seen);
endtask
