// COLD FLAG AFTER FAILED TRAININGS
// Lanes are killed on a live link until three good lanes are left, so every training fails in the result
// state. After each failure both dies are read in back-off and their cold flags compared with the rules of
// the specification: set once the die's own run of failures reaches its COLD_AFTER, or on leaving request
// when the peer's train request carried the cold flag, and cleared only by a commit.
localparam int unsigned StatusUp = 6;
localparam int unsigned StatusCold = 7;
localparam int unsigned ColdAfterReset = 3;
localparam int unsigned ColdGoodLanes = 3;
localparam longint unsigned ColdFailLimit = 60000;  // cycles from one failure to the next

logic [NumLanes-1:0] cold_base_mask;  // dead lanes of the draw
string cold_flags;                    // cold flags A and B seen in back-off, per failure

// every lane dead but ColdGoodLanes of the drawn good ones, the same both ways
task automatic cold_kill_lanes();
  int unsigned lane;
  int unsigned good;
  dead_mask = cold_base_mask;
  good = NumLanes - $countones(dead_mask);
  while (good > ColdGoodLanes) begin
    lane = $urandom % NumLanes;
    if (!dead_mask[lane]) begin
      dead_mask[lane] = 1'b1;
      good--;
    end
  end
  for (int d = 0; d < NumDirs; d++)
    for (int p = 0; p < NumLanes; p++) u_phy.dead[d][p] = dead_mask[p];
endtask

task automatic cold_restore_lanes();
  dead_mask = cold_base_mask;
  for (int d = 0; d < NumDirs; d++)
    for (int p = 0; p < NumLanes; p++) u_phy.dead[d][p] = dead_mask[p];
endtask

// Waits until CNT_TRAIN_FAIL of the die reads `count` with the die in back-off. The counter is read on both
// sides of the status read, so the status belongs to the back-off that follows exactly that failure.
task automatic cold_wait_backoff(input int unsigned die, input int unsigned count, output logic [31:0] status);
  logic [31:0] fails_before;
  logic [31:0] fails_after;
  longint unsigned start;
  bit seen;
  start = cycle;
  seen = 0;
  while (!seen) begin
    reg_read(die, RegCntTrainFail, fails_before);
    reg_read(die, RegStatus, status);
    reg_read(die, RegCntTrainFail, fails_after);
    if (fails_before == count && fails_after == count && status_state(status[StatusStateLsb+:4]) == LS_BACKOFF) begin
      seen = 1;
    end else if (fails_after > count) begin
      tb_error($sformatf("die %s: CNT_TRAIN_FAIL reached %0d without the die seen in back-off at %0d", die_name(die),
                         fails_after, count));
      return;
    end else if (cycle - start > ColdFailLimit) begin
      tb_error($sformatf("die %s: no failed training %0d within %0d cycles (CNT_TRAIN_FAIL %0d, state %0d)",
                         die_name(die), count, ColdFailLimit, fails_after, status_state(status[StatusStateLsb+:4])));
      return;
    end else begin
      repeat (16) @(posedge clk);
    end
  end
endtask

// One run of `fails` failed trainings after a commit, with COLD_AFTER set to limit[d] on die d. The lanes are
// killed on the live link and restored in the back-off after the last failure, so the next training comes up.
task automatic cold_row(input string name, input int unsigned limit[NumDies], input int unsigned fails);
  logic [31:0] base[NumDies];
  logic [31:0] status;
  bit cold_want[NumDies];
  bit cold_prev[NumDies];
  bit down_want[NumDies];
  bit own;
  bit peer;

  for (int d = 0; d < NumDies; d++) begin
    reg_write(d, RegColdAfter, limit[d]);
    reg_read(d, RegCntTrainFail, base[d]);
    cold_prev[d] = 0;
    down_want[d] = 0;
  end
  cold_flags = {cold_flags, " ", name, "="};
  cold_kill_lanes();

  for (int unsigned k = 1; k <= fails; k++) begin
    // In training k a die leaves request holding the peer's train request, which carries the peer's flag
    // from after failure k - 1. Flags set at failure k reach the peer only in training k + 1.
    for (int d = 0; d < NumDies; d++) begin
      own = limit[d] != 0 && k >= limit[d];
      peer = cold_prev[1-d];
      cold_want[d] = cold_prev[d] || own || peer;
    end
    for (int d = 0; d < NumDies; d++) begin
      cold_wait_backoff(d, base[d] + k, status);
      if (status[StatusUp]) tb_error($sformatf("die %s: STATUS %08h with up set in back-off", die_name(d), status));
      if (status[StatusCold] !== cold_want[d])
        tb_error($sformatf("%s, failure %0d: die %s (COLD_AFTER %0d) shows cold %0b in back-off, expected %0b",
                           name, k, die_name(d), limit[d], status[StatusCold], cold_want[d]));
      // down for good from back-off with the cold flag until the next cold link-up
      if (status[StatusCold]) down_want[d] = 1;
      if (status[StatusAxiDown] !== down_want[d])
        tb_error($sformatf("%s, failure %0d: die %s shows axi_down %0b in back-off with cold %0b, expected %0b",
                           name, k, die_name(d), status[StatusAxiDown], status[StatusCold], down_want[d]));
      cold_flags = {cold_flags, $sformatf("%0b", status[StatusCold])};
    end
    cold_flags = {cold_flags, (k < fails) ? "," : ""};
    cold_prev = cold_want;
  end
  cold_restore_lanes();
endtask

// after a commit both flags are clear and the link is not down for good
task automatic cold_check_up(input string name);
  logic [31:0] value;
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegStatus, value);
    if (value[StatusCold] || value[StatusAxiDown])
      tb_error($sformatf("%s: die %s STATUS %08h after the link-up, expected cold and axi_down clear", name,
                         die_name(d), value));
  end
endtask

task automatic cold_link_up(input string name, input bit cold, output longint unsigned relink);
  int unsigned linkups;
  linkups = tb_cold_linkups;
  wait_link_up(200000, relink);
  if (cold && tb_cold_linkups == linkups)
    tb_error($sformatf("%s: no link-up message with the cold bit after a die went cold", name));
  if (!cold && tb_cold_linkups != linkups)
    tb_error($sformatf("%s: %0d link-up messages with the cold bit, the link-up must be warm", name,
                       tb_cold_linkups - linkups));
  cold_check_up(name);
  check_link_shape(16);
endtask

task automatic test_cold_after();
  logic [31:0] value;
  int unsigned limit[NumDies];
  longint unsigned relink[3];

  bring_up(1'b1, 2, 1'b1, WIDTH_X16);
  cold_base_mask = dead_mask;
  cold_flags = "";
  cold_check_up("first link-up");
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegColdAfter, value);
    if (value != ColdAfterReset)
      tb_error($sformatf("die %s: COLD_AFTER reads %0d after reset, expected %0d", die_name(d), value, ColdAfterReset));
  end

  // two failures under traffic and a warm link-up
  limit = '{ColdAfterReset, 0};
  traffic(1, 1, 70, 70, 40, 0);
  repeat (2000) @(posedge clk);
  cold_row("warm", limit, 2);
  cold_link_up("warm", 1'b0, relink[0]);
  repeat (3000) @(posedge clk);
  drain(40000);
  for (int d = 0; d < NumDirs; d++)
    for (int c = 0; c < NumChans; c++)
      if (model.total(d, c, 2) != 0)
        tb_error($sformatf("%s %s: %0d transfers lost at the warm link-up", dir_name(d), chan_name(c),
                           model.total(d, c, 2)));

  // The commit restarted the count, so die A goes cold at the third failure of the new row and not before.
  // Die B, with the rule off, follows one training later by the peer rule.
  cold_row("cold_a", limit, 4);
  cold_link_up("cold_a", 1'b1, relink[1]);

  // COLD_AFTER 2 on die B, and the rule off on die A
  limit = '{0, 2};
  cold_row("cold_b", limit, 3);
  cold_link_up("cold_b", 1'b1, relink[2]);

  // traffic after the cold link-up starts from sequence 0
  traffic(1, 1, 70, 70, 40, 0);
  repeat (3000) @(posedge clk);
  drain(40000);
  if (u_mon_ab.first_seq != 0 || u_mon_ba.first_seq != 0)
    tb_error($sformatf("first payload sequence after the cold link-up A>B %0d, B>A %0d, expected 0",
                       u_mon_ab.first_seq, u_mon_ba.first_seq));
  health_check(0);
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegCntTrainFail, value);
    cold_flags = {cold_flags, $sformatf(" fails_%s=%0d", die_name(d), value)};
  end
  figures = $sformatf("flags_ab%s relink=%0d/%0d/%0d cold_linkup_msgs=%0d %s %s", cold_flags, relink[0], relink[1],
                      relink[2], tb_cold_linkups, phy_figures(), traffic_figures());
endtask
