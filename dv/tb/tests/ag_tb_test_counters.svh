// Bit errors on one active lane A>B after lock give marker errors on that physical lane of die B only.
// The counter keeps its value through reads and through writes to other registers, and a write to it
// clears it. The CRC and marker triggers are off, so the link stays up without traffic.
task automatic test_marker_count();
  int unsigned lane;
  logic [31:0] value;
  logic [31:0] count;
  logic [31:0] again;

  draw_phy(1'b0, 0, 1'b0);
  reset_both(16);
  reg_write(DieA, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  reg_write(DieB, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  for (int d = 0; d < NumDies; d++) begin
    reg_write(d, RegAmInterval, 32'd512);
    reg_write(d, RegCrcThresh, 32'h0000_1000);
    reg_write(d, RegMarkerThresh, 32'h0);
  end
  reg_write(DieA, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  reg_write(DieB, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  check_link_shape(16);

  // errors on one active lane for about forty marker intervals
  do lane = $urandom % NumLanes; while (!expected_lanes(16)[lane]);
  u_phy.error_ppm[0][lane] = 100000;
  repeat (40 * 512 + 2000) @(posedge clk);
  u_phy.error_ppm[0][lane] = 0;
  repeat (4 * 512) @(posedge clk);
  if (!link_up(DieA) || !link_up(DieB)) tb_error("link left up with both retrain triggers off");

  // only the noisy lane of the receiving die counts
  for (int d = 0; d < NumDies; d++)
    for (int p = 0; p < NumLanes; p++) begin
      reg_read(d, RegCntMarker0 + 12'(4 * p), value);
      if (d == DieB && p == lane) count = value;
      else if (value != 0)
        tb_error($sformatf("die %s: %0d marker errors on clean physical lane %0d", die_name(d), value, p));
    end
  if (count == 0 || count > 32'hFFFF)
    tb_error($sformatf("die B: marker count %0d on the noisy lane %0d, %0d bit errors sent", count, lane,
                       u_phy.bit_errors[0]));

  // reads and other writes leave it, a write to it clears it
  reg_read(DieB, RegCntMarker0 + 12'(4 * lane), again);
  if (again != count)
    tb_error($sformatf("die B: marker count of lane %0d read %0d, then %0d with no errors since", lane, count,
                       again));
  reg_write(DieB, RegIntEnable, 32'h0);
  reg_write(DieB, RegCntMarker0 + 12'(4 * ((lane + 1) % NumLanes)), 32'h0);
  reg_read(DieB, RegCntMarker0 + 12'(4 * lane), again);
  if (again != count)
    tb_error($sformatf("die B: marker count of lane %0d went from %0d to %0d on writes to other registers", lane,
                       count, again));
  reg_write(DieB, RegCntMarker0 + 12'(4 * lane), 32'h0);
  reg_read(DieB, RegCntMarker0 + 12'(4 * lane), again);
  if (again != 0) tb_error($sformatf("die B: marker count of lane %0d reads %0d after its clear", lane, again));

  health_check(0);
  reg_read(DieB, RegCntRetrain, value);
  if (value != 0) tb_error($sformatf("die B: %0d retrains with both retrain triggers off", value));
  figures = $sformatf("linkup=%0d noisy_lane=%0d bit_errors=%0d marker_errors=%0d %s", linkup_cycles, lane,
                      u_phy.bit_errors[0], count, phy_figures());
endtask
