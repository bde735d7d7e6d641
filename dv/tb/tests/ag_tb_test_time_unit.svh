// TIME SYNC HELPERS
localparam int unsigned CtrlTimeMaster = 5;
localparam int unsigned CtrlSync = 6;
localparam int unsigned StatusSynced = 12;

function automatic longint unsigned time_gap();
  logic [StampW-1:0] a;
  logic [StampW-1:0] b;
  a = g_die[0].time_now;
  b = g_die[1].time_now;
  return (a > b) ? longint'(a - b) : longint'(b - a);
endfunction

task automatic wait_synced(input int unsigned die, input longint unsigned limit, input string when);
  logic [31:0] value;
  longint unsigned start;
  start = cycle;
  value = '0;
  while (!value[StatusSynced] && cycle - start < limit) reg_read(die, RegStatus, value);
  if (!value[StatusSynced])
    tb_error($sformatf("die %s: STATUS.synced not set %0d cycles %s", die_name(die), limit, when));
endtask

// both counters sampled in the same cycle, a few times over a while
task automatic check_time_agree(input string when);
  longint unsigned gap;
  longint unsigned worst;
  worst = 0;
  for (int k = 0; k < 8; k++) begin
    @(posedge clk);
    gap = time_gap();
    if (gap > worst) worst = gap;
    repeat (100 + $urandom % 200) @(posedge clk);
  end
  if (worst > 1) tb_error($sformatf("time counters %0d cycles apart %s", worst, when));
endtask

// one die is master, the dies leave reset at different cycles, and the counters must agree after sync
task automatic test_time_sync();
  logic [31:0] value;
  logic [31:0] ctrl_master;
  longint unsigned start;
  longint unsigned gap_before;
  bit dropped;
  int unsigned reads;

  draw_phy(1'b0, 0, 1'b0);
  for (int p = 0; p < NumLanes; p++) u_phy.skew[1][p] = u_phy.skew[0][p];
  ctrl_master = CtrlReset;
  ctrl_master[CtrlTimeMaster] = 1'b1;

  // The port check that time_o counts by one would fire at the slave's step, so it is off from the
  // release of the later reset until both dies report synced.
  reset_both(16);
  reset_die(DieB, 200 + $urandom % 3000);
  gap_before = time_gap();
  if (gap_before < 200) tb_error($sformatf("counters only %0d apart after the staggered reset", gap_before));
  reg_write(DieA, RegCtrl, ctrl_master);
  check_ports = 0;
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  wait_synced(DieA, 20000, "on the master after link-up");
  wait_synced(DieB, 20000, "on the slave after link-up");
  check_ports = 1;
  check_time_agree("after the first sync, slave behind");

  // CTRL.sync on the master: synced drops when the new sync goes out and returns with its acknowledge. The
  // slave stays synced and its step is zero, so the port check stays on.
  reg_write(DieA, RegCtrl, ctrl_master | (32'h1 << CtrlSync));
  start = cycle;
  dropped = 0;
  reads = 0;
  value = '0;
  while (cycle - start < 5000 && !(dropped && value[StatusSynced])) begin
    reg_read(DieA, RegStatus, value);
    reads++;
    if (!value[StatusSynced]) dropped = 1;
  end
  if (!dropped) tb_error("master STATUS.synced did not drop after CTRL.sync");
  if (!value[StatusSynced]) tb_error("master STATUS.synced not back 5000 cycles after CTRL.sync");
  reg_read(DieB, RegStatus, value);
  if (!value[StatusSynced]) tb_error("slave STATUS.synced cleared by the master's CTRL.sync");
  reg_read(DieA, RegCtrl, value);
  if (value != ctrl_master) tb_error($sformatf("CTRL reads %08h after CTRL.sync, expected %08h", value, ctrl_master));
  check_time_agree("after CTRL.sync");

  // CTRL.sync on the slave has no effect
  reg_write(DieB, RegCtrl, CtrlReset | (32'h1 << CtrlSync));
  repeat (2000) @(posedge clk);
  reg_read(DieA, RegStatus, value);
  if (!value[StatusSynced]) tb_error("master STATUS.synced cleared by CTRL.sync on the slave");

  // a reset of the master puts the slave ahead, so it steps back
  reset_die(DieA, 16);
  reg_write(DieA, RegCtrl, ctrl_master);
  check_ports = 0;
  gap_before = time_gap();
  wait_link_up(200000, linkup_cycles);
  wait_synced(DieA, 20000, "on the master after its reset");
  wait_synced(DieB, 20000, "on the slave after the master's reset");
  check_ports = 1;
  check_time_agree("after the master's reset, slave ahead");
  health_check(0);
  figures = $sformatf("linkup=%0d gap_before=%0d reads=%0d %s", linkup_cycles, gap_before, reads, phy_figures());
endtask
