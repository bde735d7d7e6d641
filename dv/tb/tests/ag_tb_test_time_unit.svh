// TIME SYNC HELPERS

function automatic longint unsigned unit_time_gap();
  logic [StampW-1:0] a;
  logic [StampW-1:0] b;
  a = g_die[0].time_now;
  b = g_die[1].time_now;
  return (a > b) ? longint'(a - b) : longint'(b - a);
endfunction

task automatic unit_wait_synced(input int unsigned die, input longint unsigned limit, input string when);
  logic [31:0] value;
  longint unsigned start;
  start = cycle;
  value = '0;
  while (!value[StatusSynced] && cycle - start < limit) reg_read(die, RegStatus, value);
  if (!value[StatusSynced])
    tb_error($sformatf("die %s: STATUS.synced not set %0d cycles %s", die_name(die), limit, when));
endtask

// both counters sampled in the same cycle, a few times over a while
task automatic unit_time_agree(input string when);
  longint unsigned gap;
  longint unsigned worst;
  worst = 0;
  for (int k = 0; k < 8; k++) begin
    @(posedge clk);
    gap = unit_time_gap();
    if (gap > worst) worst = gap;
    repeat (100 + $urandom % 200) @(posedge clk);
  end
  if (worst > 1) tb_error($sformatf("time counters %0d cycles apart %s", worst, when));
endtask

task automatic unit_wait_status(input int unsigned die, input int unsigned bit_index, input bit want,
                               input longint unsigned limit, input string when);
  logic [31:0] value;
  longint unsigned start;
  start = cycle;
  reg_read(die, RegStatus, value);
  while (value[bit_index] != want && cycle - start < limit) reg_read(die, RegStatus, value);
  if (value[bit_index] != want)
    tb_error($sformatf("die %s: STATUS bit %0d not %0b within %0d cycles %s", die_name(die), bit_index, want, limit,
                       when));
endtask

// a refused write keeps the old value and sets ERR_STATUS.det_refused, an accepted one sets nothing
task automatic unit_det_write(input int unsigned die, input logic [11:0] addr, input logic [31:0] data,
                               input bit accept, input logic [31:0] expect_value);
  logic [31:0] value;
  reg_write(die, RegErrStatus, 32'h1 << ErrDetRefused);
  reg_write(die, addr, data);
  reg_read(die, addr, value);
  if (value != expect_value)
    tb_error($sformatf("die %s: register %03h reads %0d after writing %0d, expected %0d", die_name(die), addr, value,
                       data, expect_value));
  reg_read(die, RegErrStatus, value);
  if (value[ErrDetRefused] == accept)
    tb_error($sformatf("die %s: ERR_STATUS.det_refused %0b after writing %0d to %03h", die_name(die),
                       value[ErrDetRefused], data, addr));
endtask

task automatic unit_det_writes(input int unsigned die);
  logic [31:0] min;
  logic [31:0] low;
  reg_read(die, RegTrainedMin, min);
  low = (min > 24) ? min : 24;
  unit_det_write(die, RegDetN, 32'd64, min <= 64, 32'd64);
  unit_det_write(die, RegDetN, 32'd23, 0, 32'd64);
  unit_det_write(die, RegDetN, 32'd65, 0, 32'd64);
  if (low <= 64) begin
    unit_det_write(die, RegDetN, low, 1, low);
    if (low > 24) unit_det_write(die, RegDetN, low - 1, 0, low);
    unit_det_write(die, RegDetN, 32'd64, 1, 32'd64);
  end
  unit_det_write(die, RegStreamShare, 32'd0, 0, 32'd2);
  unit_det_write(die, RegStreamShare, 32'd3, 0, 32'd2);
  unit_det_write(die, RegStreamShare, 32'd1, 1, 32'd1);
  unit_det_write(die, RegStreamShare, 32'd2, 1, 32'd2);
endtask

// one die is master, the dies leave reset at different cycles, and the counters must agree after sync
task automatic test_time_sync();
  logic [31:0] value;
  logic [31:0] ctrl_master;
  logic [31:0] trained_min[NumDies];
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
  gap_before = unit_time_gap();
  if (gap_before < 200) tb_error($sformatf("counters only %0d apart after the staggered reset", gap_before));
  reg_write(DieA, RegCtrl, ctrl_master);
  check_ports = 0;
  poll_en = 1;
  wait_link_up(200000, linkup_cycles);
  unit_wait_synced(DieA, 20000, "on the master after link-up");
  unit_wait_synced(DieB, 20000, "on the slave after link-up");
  check_ports = 1;
  unit_time_agree("after the first sync, slave behind");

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
  unit_time_agree("after CTRL.sync");

  // DET_N and STREAM_SHARE refusals
  unit_det_writes(DieA);

  // deterministic mode on both dies: acceptance opens once synced unless DET_N is below TRAINED_MIN, and the
  // master's acceptance closes for a sync
  for (int d = 0; d < NumDies; d++) begin
    reg_read(d, RegTrainedMin, trained_min[d]);
    value = (d == DieA) ? ctrl_master : CtrlReset;
    value[CtrlDetMode] = 1'b1;
    reg_write(d, RegCtrl, value);
  end
  for (int d = 0; d < NumDies; d++) begin
    if (trained_min[d] <= 64) begin
      unit_wait_status(d, StatusDetOpen, 1'b1, 2000, "after det_mode was set");
    end else begin
      repeat (2000) @(posedge clk);
      unit_wait_status(d, StatusDetOpen, 1'b0, 1, "with DET_N below TRAINED_MIN");
    end
  end
  if (trained_min[DieA] <= 64) begin
    value = ctrl_master;
    value[CtrlDetMode] = 1'b1;
    reg_write(DieA, RegCtrl, value | (32'h1 << CtrlSync));
    unit_wait_status(DieA, StatusDetOpen, 1'b0, 200, "on the master after CTRL.sync");
    unit_wait_status(DieA, StatusDetOpen, 1'b1, 5000, "on the master after the sync exchange");
  end
  for (int d = 0; d < NumDies; d++) reg_write(d, RegCtrl, (d == DieA) ? ctrl_master : CtrlReset);
  for (int d = 0; d < NumDies; d++) unit_wait_status(d, StatusDetOpen, 1'b0, 200, "after det_mode was cleared");
  unit_time_agree("after the deterministic-mode sync");

  // CTRL.sync on the slave has no effect
  reg_write(DieB, RegCtrl, CtrlReset | (32'h1 << CtrlSync));
  repeat (2000) @(posedge clk);
  reg_read(DieA, RegStatus, value);
  if (!value[StatusSynced]) tb_error("master STATUS.synced cleared by CTRL.sync on the slave");

  // a reset of the master puts the slave ahead, so it steps back
  reset_die(DieA, 16);
  reg_write(DieA, RegCtrl, ctrl_master);
  check_ports = 0;
  gap_before = unit_time_gap();
  wait_link_up(200000, linkup_cycles);
  unit_wait_synced(DieA, 20000, "on the master after its reset");
  unit_wait_synced(DieB, 20000, "on the slave after the master's reset");
  check_ports = 1;
  unit_time_agree("after the master's reset, slave ahead");
  health_check(0);
  figures = $sformatf("linkup=%0d gap_before=%0d reads=%0d trained_min A=%0d B=%0d %s", linkup_cycles, gap_before,
                      reads, trained_min[DieA], trained_min[DieB], phy_figures());
endtask
