// BAD LANES IN ONE DIRECTION
// Each training has 15, 7 or 3 good lanes in one direction and up to two repaired lanes in the other, so the
// two dies count different numbers of good lanes. The width follows the narrower direction, and each direction
// keeps its own lane map. One lane more in the narrow direction, as seen by either die, would give x16, x8 or
// x4 on that die alone.
localparam int unsigned OnewayNoisyPpm = 50000;
localparam int unsigned OnewayFailCycles = 20000;

logic [NumLanes-1:0] oneway_bad[NumDirs];  // sender numbering

function automatic int unsigned oneway_good(input int unsigned dir);
  return NumLanes - $countones(oneway_bad[dir]);
endfunction

function automatic int unsigned oneway_width();
  int unsigned good;
  good = (oneway_good(0) < oneway_good(1)) ? oneway_good(0) : oneway_good(1);
  if (good >= 16) return 16;
  if (good >= 8) return 8;
  if (good >= 4) return 4;
  return 0;
endfunction

// the first good lanes of a direction up to the width, in the sender's numbering
function automatic logic [NumLanes-1:0] oneway_lanes(input int unsigned dir, input int unsigned width);
  logic [NumLanes-1:0] lanes;
  int unsigned taken;
  lanes = '0;
  taken = 0;
  for (int p = 0; p < NumLanes; p++)
    if (!oneway_bad[dir][p] && taken < width) begin
      lanes[p] = 1'b1;
      taken++;
    end
  return lanes;
endfunction

function automatic logic [NumLanes-1:0] oneway_rx_lanes(input int unsigned dir, input int unsigned width);
  logic [NumLanes-1:0] lanes;
  logic [NumLanes-1:0] rx_lanes;
  lanes = oneway_lanes(dir, width);
  for (int p = 0; p < NumLanes; p++) rx_lanes[p] = u_phy.reverse[dir] ? lanes[NumLanes-1-p] : lanes[p];
  return rx_lanes;
endfunction

function automatic string oneway_dir_name(input int unsigned dir);
  return (dir == 0) ? "A>B" : "B>A";
endfunction

// One bad lane of the narrow direction is noisy rather than dead, so that the pattern test has to reject it.
task automatic oneway_draw(input int unsigned narrow, input int unsigned good);
  int unsigned lane;
  int unsigned repaired;
  int unsigned noisy;

  draw_phy(1'b1, 0, 1'b0);
  oneway_bad[narrow] = '0;
  oneway_bad[1-narrow] = '0;
  while (oneway_good(narrow) > good) begin
    lane = $urandom % NumLanes;
    oneway_bad[narrow][lane] = 1'b1;
  end
  repaired = $urandom % 3;
  while (oneway_good(1 - narrow) > NumLanes - repaired) begin
    lane = $urandom % NumLanes;
    oneway_bad[1-narrow][lane] = 1'b1;
  end
  do noisy = $urandom % NumLanes; while (!oneway_bad[narrow][noisy]);

  for (int d = 0; d < NumDirs; d++) begin
    for (int p = 0; p < NumLanes; p++) begin
      u_phy.dead[d][p] = oneway_bad[d][p] && !(d == narrow && p == noisy);
      u_phy.error_ppm[d][p] = (d == narrow && p == noisy) ? OnewayNoisyPpm : 0;
    end
  end
endtask

// width, reversal and lane sets of both dies and both wires against the masks
task automatic oneway_check_shape(input string tag);
  int unsigned width;
  logic [NumLanes-1:0] tx_lanes;
  logic [NumLanes-1:0] rx_lanes;
  logic [31:0] value;

  width = oneway_width();
  for (int d = 0; d < NumDies; d++) begin
    // die d sends on direction d and receives on the other
    tx_lanes = oneway_lanes(d, width);
    rx_lanes = oneway_rx_lanes(1 - d, width);
    reg_read(d, RegStatus, value);
    if (status_width(value[StatusWidthLsb+:2]) != width)
      tb_error($sformatf("%s: die %s status width x%0d, expected x%0d", tag, die_name(d),
                         status_width(value[StatusWidthLsb+:2]), width));
    if (value[StatusReversed] !== u_phy.reverse[1-d])
      tb_error($sformatf("%s: die %s status reversed %0b, expected %0b", tag, die_name(d), value[StatusReversed],
                         u_phy.reverse[1-d]));
    reg_read(d, RegLaneTx, value);
    if (value[NumLanes-1:0] !== tx_lanes)
      tb_error($sformatf("%s: die %s transmit lanes %05h, expected %05h", tag, die_name(d), value[NumLanes-1:0],
                         tx_lanes));
    reg_read(d, RegLaneRx, value);
    if (value[NumLanes-1:0] !== rx_lanes)
      tb_error($sformatf("%s: die %s receive lanes %05h, expected %05h", tag, die_name(d), value[NumLanes-1:0],
                         rx_lanes));
  end

  repeat (2 * AmIntervalDefault) begin
    if (u_mon_ab.mode == MonFlit && u_mon_ba.mode == MonFlit) break;
    @(posedge clk);
  end
  if (u_mon_ab.session_width != width || u_mon_ab.session_lanes != oneway_lanes(0, width))
    tb_error($sformatf("%s: wire A>B x%0d on lanes %05h, expected x%0d on %05h", tag, u_mon_ab.session_width,
                       u_mon_ab.session_lanes, width, oneway_lanes(0, width)));
  if (u_mon_ba.session_width != width || u_mon_ba.session_lanes != oneway_lanes(1, width))
    tb_error($sformatf("%s: wire B>A x%0d on lanes %05h, expected x%0d on %05h", tag, u_mon_ba.session_width,
                       u_mon_ba.session_lanes, width, oneway_lanes(1, width)));
endtask

task automatic test_lanes_oneway();
  int unsigned narrow[6] = '{0, 1, 1, 0, 0, 1};
  int unsigned good[6] = '{15, 15, 7, 7, 3, 3};
  logic [31:0] value;
  string tag;
  string shapes;
  int unsigned beats;

  shapes = "";
  beats = 0;
  foreach (good[i]) begin
    oneway_draw(narrow[i], good[i]);
    tag = $sformatf("%s %0d good, %s %0d good", oneway_dir_name(narrow[i]), good[i],
                    oneway_dir_name(1 - narrow[i]), oneway_good(1 - narrow[i]));
    if (i == 0) reset_both(16);
    else reset_pair(16);
    poll_en = 1;

    if (oneway_width() != 0) begin
      wait_link_up(200000, linkup_cycles);
      oneway_check_shape(tag);
      traffic(1, 1, 70, 70, 50, 0);
      repeat (3000) @(posedge clk);
      drain(20000);
      health_check(1);
      shapes = {shapes, $sformatf(" %s:%0d/%0d:x%0d:delay=%0d", oneway_dir_name(narrow[i]), good[i],
                                  oneway_good(1 - narrow[i]), oneway_width(), wire_delay + 1)};
    end else begin
      // fewer than four good lanes one way fails every training on both dies
      repeat (OnewayFailCycles) begin
        @(posedge clk);
        for (int d = 0; d < NumDies; d++)
          if (link_up(d)) tb_error($sformatf("%s: die %s up", tag, die_name(d)));
      end
      for (int d = 0; d < NumDies; d++) begin
        reg_read(d, RegCntTrainFail, value);
        if (value == 0) tb_error($sformatf("%s: die %s failed no training", tag, die_name(d)));
      end
      shapes = {shapes, $sformatf(" %s:%0d:down", oneway_dir_name(narrow[i]), good[i])};
    end
    poll_en = 0;
    repeat (20) @(posedge clk);
  end

  figures = $sformatf("%s %s", shapes, traffic_figures());
endtask
