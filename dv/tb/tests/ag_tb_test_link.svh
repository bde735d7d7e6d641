// link-up and stream at one width
task automatic test_link(input width_e max_width, input int unsigned dead_lanes);
  irq_on_link_up = 1;
  bring_up(1'b0, dead_lanes, 1'b0, max_width);
  irq_check();
  check_link_shape(width_lanes(max_width));
  traffic(1, 0, 80, 70, 0, 0);
  repeat (6000) @(posedge clk);
  drain(20000);
  if (delivered(0, ChStream) < 500 || delivered(1, ChStream) < 500)
    tb_error("too few stream beats delivered");
  health_check(1);
  figures = $sformatf("linkup=%0d width=x%0d %s %s %s", linkup_cycles, expected_width(width_lanes(max_width)),
                      phy_figures(), traffic_figures(), wire_figures());
endtask

// random skew, reversal and dead lanes, stream and coherence
task automatic test_lanes();
  bring_up(1'b1, 14, 1'b1, WIDTH_X16);
  check_link_shape(16);
  traffic(1, 1, 70, 70, 50, 0);
  repeat (5000) @(posedge clk);
  drain(20000);
  health_check(1);
  figures = $sformatf("linkup=%0d width=x%0d %s %s %s", linkup_cycles, expected_width(16), phy_figures(),
                      traffic_figures(), wire_figures());
endtask

// one noisy lane in the pattern test must be mapped out
task automatic test_pattern_error();
  int unsigned lane;
  draw_phy(1'b1, 0, 1'b0);
  lane = $urandom % NumLanes;
  for (int d = 0; d < NumDirs; d++) u_phy.error_ppm[d][lane] = 50000;
  dead_mask[lane] = 1'b1;
  reset_both(16);
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  check_link_shape(16);
  traffic(1, 1, 70, 70, 50, 0);
  repeat (4000) @(posedge clk);
  drain(20000);
  health_check(1);
  figures = $sformatf("linkup=%0d noisy_lane=%0d bit_errors=%0d %s %s %s", linkup_cycles, lane,
                      u_phy.bit_errors[0] + u_phy.bit_errors[1], phy_figures(), traffic_figures(), wire_figures());
endtask

