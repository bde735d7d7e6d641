// RESET OF BOTH DIES AFTER A TRAINING
// Both resets start on a clock edge with no APB transfer open, as in reset_die, so that the port checks see
// every output low from the first reset cycle.
task automatic reset_pair(input int unsigned cycles);
  for (int d = 0; d < NumDies; d++) poll_hold[d] = 1;
  while (apb_busy(DieA) || apb_busy(DieB)) @(posedge clk);
  @(posedge clk);
  for (int d = 0; d < NumDies; d++) rst_n[d] <= 1'b0;
  @(negedge clk);
  for (int d = 0; d < NumDies; d++) begin
    model.die_reset(d, cycle);
    status_fresh[d] = 0;
    was_up[d] = 0;
  end
  repeat (cycles) @(posedge clk);
  for (int d = 0; d < NumDies; d++) begin
    rst_n[d] <= 1'b1;
    reset_release[d] = cycle + 1;
  end
  fork
    first_access_check(DieA);
    first_access_check(DieB);
  join
  for (int d = 0; d < NumDies; d++) poll_hold[d] = 0;
endtask


// WIDTH AT THE LANE COUNT BOUNDARIES
// Exactly 15, 7 and 3 good lanes each way. One lane more would give x16, x8 and x4, so a lane counted twice or
// a count that reads past the last lane shows as a wider link or as a link on fewer lanes than its width.
task automatic test_lanes_edge();
  int unsigned good[3] = '{15, 7, 3};
  logic [31:0] value;
  string shapes;

  shapes = "";
  foreach (good[i]) begin
    draw_phy(1'b1, NumLanes - good[i], 1'b0);
    if (i == 0) reset_both(16);
    else reset_pair(16);
    poll_en = 1;

    if (good[i] >= 4) begin
      wait_link_up(200000, linkup_cycles);
      check_link_shape(16);
      health_check(1);
      shapes = {shapes, $sformatf(" good=%0d:x%0d", good[i], expected_width(16))};
    end else begin
      // below four good lanes every training fails in the result state and the link stays down
      repeat (60000) begin
        @(posedge clk);
        for (int d = 0; d < NumDies; d++)
          if (link_up(d)) tb_error($sformatf("die %s up on %0d good lanes", die_name(d), good[i]));
      end
      for (int d = 0; d < NumDies; d++) begin
        reg_read(d, RegCntTrainFail, value);
        if (value == 0) tb_error($sformatf("die %s: no failed training on %0d good lanes", die_name(d), good[i]));
        shapes = {shapes, $sformatf(" good=%0d:fails_%s=%0d", good[i], die_name(d), value)};
      end
    end
    poll_en = 0;
    repeat (20) @(posedge clk);
  end
  figures = $sformatf("%s %s", shapes, phy_figures());
endtask


// PATTERN TEST WINDOW
// Every scrambled word of one A>B lane is sent with bit 0 flipped while die A sends the pattern, and the pattern
// words themselves are left intact so that the lane stays aligned. A window of PATTERN_WORDS + 1 = 64 cycles
// then holds exactly two pattern words and 62 wrong words, whatever its phase, so the lane must pass with an
// error limit of 62 and fail with 61.
localparam int unsigned PhyLineDepth = 64;
localparam int unsigned WindowWords = 63;
localparam int unsigned WindowWrong = 62;

bit corrupt_on;
int unsigned corrupt_lane;
int unsigned corrupt_count;

task automatic corrupt_pattern_lane();
  int unsigned slot;
  int unsigned since;
  bit in_block;
  logic [LaneW-1:0] word;

  in_block = 0;
  since = 0;
  while (corrupt_on) begin
    @(negedge clk);
    slot = (u_phy.line_ptr + PhyLineDepth - 1) % PhyLineDepth;
    word = u_phy.line[0][corrupt_lane][slot];
    if (word[31:16] == 16'h9C3E) begin
      in_block = 1;
      since = 0;
    end else if (in_block && since < 31) begin
      since++;
      if (word[31:16] != 16'hF628 && word[31:16] != 16'h5C71) begin
        u_phy.line[0][corrupt_lane][slot] = word ^ 32'd1;
        corrupt_count++;
      end
    end else begin
      in_block = 0;
    end
  end
endtask

// one training with the given error limit, returns whether die B heard the lane good
task automatic pattern_window_run(input int unsigned err_max, input bit first, output bit lane_good);
  logic [31:0] value;
  logic [NumLanes-1:0] tx_lanes;
  logic [NumLanes-1:0] rx_lanes;
  logic [NumLanes-1:0] with_lane;
  logic [NumLanes-1:0] without_lane;

  with_lane = 18'h0FFFF;
  without_lane = 18'h1FFFF & ~(18'd1 << corrupt_lane);

  if (first) reset_both(16);
  else reset_pair(16);
  for (int d = 0; d < NumDies; d++) reg_write(d, RegCtrl, ctrl_value(1'b0, WIDTH_X16, 1'b0));
  for (int d = 0; d < NumDies; d++) reg_write(d, RegPatternWords, (err_max << 16) | WindowWords);
  corrupt_on = 1;
  corrupt_count = 0;
  fork
    corrupt_pattern_lane();
  join_none
  for (int d = 0; d < NumDies; d++) reg_write(d, RegCtrl, ctrl_value(1'b1, WIDTH_X16, 1'b0));
  poll_en = 1;
  wait_link_up(400000, linkup_cycles);
  corrupt_on = 0;
  repeat (4) @(posedge clk);

  reg_read(DieA, RegLaneTx, value);
  tx_lanes = value[NumLanes-1:0];
  reg_read(DieB, RegLaneRx, value);
  rx_lanes = value[NumLanes-1:0];
  if (tx_lanes != rx_lanes)
    tb_error($sformatf("err_max=%0d: die A sends on %05h, die B receives on %05h", err_max, tx_lanes, rx_lanes));
  if (tx_lanes != with_lane && tx_lanes != without_lane)
    tb_error($sformatf("err_max=%0d: die A sends on %05h, expected %05h or %05h", err_max, tx_lanes, with_lane,
                       without_lane));
  if (corrupt_count < 2 * WindowWrong)
    tb_error($sformatf("err_max=%0d: only %0d words corrupted, the window may not be covered", err_max,
                       corrupt_count));
  lane_good = tx_lanes[corrupt_lane];
  reg_read(DieB, RegCntTrainFail, value);
  if (value != 0) tb_error($sformatf("err_max=%0d: die B failed %0d trainings", err_max, value));
  poll_en = 0;
  repeat (20) @(posedge clk);
endtask

task automatic test_pattern_window();
  bit good_at_limit;
  bit good_below;

  draw_phy(1'b0, 0, 1'b0);
  corrupt_lane = $urandom % 16;
  for (int d = 0; d < NumDirs; d++) begin
    // the lanes must be aligned well before the window opens, which a slow sideband guarantees
    u_phy.sb_delay[d] = 200;
    u_phy.skew[d][corrupt_lane] = 0;
  end

  pattern_window_run(WindowWrong, 1'b1, good_at_limit);
  pattern_window_run(WindowWrong - 1, 1'b0, good_below);
  if (!good_at_limit)
    tb_error($sformatf("lane %0d with %0d wrong words in the window fails at a limit of %0d", corrupt_lane,
                       WindowWrong, WindowWrong));
  if (good_below)
    tb_error($sformatf("lane %0d with %0d wrong words in the window passes at a limit of %0d", corrupt_lane,
                       WindowWrong, WindowWrong - 1));
  figures = $sformatf("lane=%0d good_at_%0d=%0b good_at_%0d=%0b %s", corrupt_lane, WindowWrong, good_at_limit,
                      WindowWrong - 1, good_below, phy_figures());
endtask


// LOCKED MESSAGE RESENT IN PING
// Every locked message of die A is lost until A's lanes carry flits, so die B can only learn of A's lock from
// the locked messages that A keeps sending in the ping state. The link must come up without a failed training.
localparam int MonFlit = 3;  // mode of the wire monitor while flits run

task automatic test_locked_ping();
  longint unsigned start;
  longint unsigned ping_seen;
  int unsigned dropped;
  logic [31:0] value;

  draw_phy(1'b0, 0, 1'b0);
  u_phy.sb_drop_op[0] = SB_LOCKED;
  u_phy.sb_drop_left[0] = -1;
  reset_both(16);
  poll_en = 1;

  start = cycle;
  while (u_mon_ab.mode != MonFlit && cycle - start < 100000) @(posedge clk);
  if (u_mon_ab.mode != MonFlit) tb_error("wire A>B: no flits within 100000 cycles");
  ping_seen = cycle;
  u_phy.sb_drop_left[0] = 0;
  u_phy.sb_drop_op[0] = SB_NONE;
  dropped = u_phy.sb_dropped_op[0][SB_LOCKED];
  if (dropped == 0) tb_error("die A sent no locked message before its lanes carried flits");

  wait_link_up(200000, linkup_cycles);
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntTrainFail, value);
    if (value != 0) tb_error($sformatf("die %s: %0d failed trainings", die_name(d), value));
  end
  traffic(1, 1, 70, 70, 50, 0);
  repeat (2000) @(posedge clk);
  drain(20000);
  health_check(0);
  figures = $sformatf("linkup=%0d flits_from_A_at=%0d locked_dropped=%0d %s %s", linkup_cycles, ping_seen - start,
                      dropped, phy_figures(), traffic_figures());
endtask
