// One active lane A>B is inverted from die B's entry to align, so that B's receiver cannot lock. Die A locks
// but must wait in align for B's locked message, and B must not leave align unlocked. Once the lane is clean
// the link comes up without a failed training.
task automatic test_align_wait();
  int unsigned lane;
  longint unsigned start;
  link_state_e state;
  logic [31:0] value;

  draw_phy(1'b0, 0, 1'b0);
  reset_both(16);
  poll_en = 1;
  start = cycle;
  while (!(status_fresh[DieB] && status_state(status_value[DieB][StatusStateLsb+:4]) == LS_ALIGN) &&
         cycle - start < 200000)
    @(posedge clk);
  if (cycle - start >= 200000) tb_error("die B never reached align");

  lane = $urandom % 16;
  u_phy.error_ppm[0][lane] = 1000000;
  repeat (3000) begin
    @(posedge clk);
    for (int d = 0; d < NumDies; d++) begin
      state = status_state(status_value[d][StatusStateLsb+:4]);
      if (status_fresh[d] && state inside {LS_PING, LS_LINKUP, LS_UP})
        tb_error($sformatf("die %s in state %0d while die B's receiver cannot lock", die_name(d), state));
    end
  end
  u_phy.error_ppm[0][lane] = 0;

  wait_link_up(200000, linkup_cycles);
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntTrainFail, value);
    if (value != 0) tb_error($sformatf("die %s: %0d failed trainings", die_name(d), value));
  end
  traffic(1, 1, 70, 70, 50, 0);
  repeat (2000) @(posedge clk);
  drain(20000);
  health_check(1);
  figures = $sformatf("linkup=%0d held_lane=%0d %s %s", linkup_cycles, lane, phy_figures(), traffic_figures());
endtask
