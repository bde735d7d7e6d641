// DETERMINISTIC ACCEPTANCE UNDER REGISTER WRITES
localparam int unsigned DwRepeats = 4;         // writes of each kind, half of them read on odd cycles
localparam int unsigned DwWatch = 24;          // cycles watched after a write that may not close acceptance
localparam int unsigned DwSyncLimit = 4000;    // cycles from CTRL.sync to synced again
localparam int unsigned DwGap = 300;           // least traffic cycles between two writes
localparam int unsigned DwKinds = 9;
localparam int unsigned CtrlCohEn = 10;

typedef enum int unsigned {
  DW_CTRL_SAME,
  DW_CTRL_SYNC,
  DW_CTRL_OTHER,
  DW_N_RAISE,
  DW_N_LOWER,
  DW_N_SAME,
  DW_SHARE_SAME,
  DW_SHARE_CHANGE,
  DW_N_LOWER_ONE
} dw_kind_e;

// one watch after a write, indexed by cycles after the write's access cycle
longint unsigned dw_write_at;
int unsigned dw_span;
bit dw_ready[$];
bit dw_valid[$];
int dw_open[$];                    // STATUS.det_open of that cycle, -1 where no read describes it
int dw_synced[$];

// per kind
int unsigned dw_writes[DwKinds];
int unsigned dw_closed_most[DwKinds];   // latest cycle after a write seen closed
int unsigned dw_beats[DwKinds];         // beats accepted inside the watches
int unsigned dw_failed[DwKinds];
int unsigned dw_calls[DwKinds];
int unsigned dw_sync_longest;

function automatic string dw_name(input dw_kind_e kind);
  case (kind)
    DW_CTRL_SAME:    return "ctrl_same";
    DW_CTRL_SYNC:    return "ctrl_sync";
    DW_CTRL_OTHER:   return "ctrl_coh_en";
    DW_N_RAISE:      return "n_raise";
    DW_N_LOWER:      return "n_lower";
    DW_N_SAME:       return "n_same";
    DW_SHARE_SAME:   return "share_same";
    DW_SHARE_CHANGE: return "share_change";
    default:         return "n_lower_one";
  endcase
endfunction

// PIN-LEVEL APB ON DIE A
// The write is followed by STATUS reads with no idle cycle between transfers, which the APB driver cannot do.
// A read describes its setup cycle, so back-to-back reads see every second cycle, and an idle cycle before
// the first read (phase 1) moves them to the other half.
function automatic void dw_pins(input bit sel, input bit enable, input bit write, input logic [11:0] addr,
                                input logic [31:0] data);
  g_die[0].u_apb.psel_o = sel;
  g_die[0].u_apb.penable_o = enable;
  g_die[0].u_apb.pwrite_o = write;
  g_die[0].u_apb.paddr_o = addr;
  g_die[0].u_apb.pwdata_o = write ? data : 32'h0;
  g_die[0].u_apb.pstrb_o = write ? 4'hF : 4'h0;
  g_die[0].u_apb.pprot_o = 3'b000;
endfunction

task automatic dw_write_watch(input logic [11:0] addr, input logic [31:0] data, input int unsigned phase,
                              input int unsigned span, input bit until_synced);
  int unsigned offset;
  int unsigned idle;
  bit in_access;
  bit dropped;
  int unsigned reopen_at;

  @(negedge clk);
  while (g_die[0].u_apb.busy) @(negedge clk);
  g_die[0].u_apb.busy = 1;

  // write
  dw_pins(1'b1, 1'b0, 1'b1, addr, data);
  @(negedge clk);
  g_die[0].u_apb.penable_o = 1'b1;
  @(posedge clk);
  if (g_die[0].pready !== 1'b1) tb_error($sformatf("die A: wait state on the write of %08h to %03h", data, addr));
  dw_write_at = cycle;
  dw_ready.delete();
  dw_valid.delete();
  dw_open.delete();
  dw_synced.delete();
  dw_ready.push_back(g_die[0].s_tready);
  dw_valid.push_back(g_die[0].s_tvalid);
  dw_open.push_back(-1);
  dw_synced.push_back(-1);

  // reads of STATUS, each one describing the cycle before its access cycle
  idle = phase;
  in_access = 0;
  dropped = 0;
  reopen_at = 0;
  offset = 0;
  dw_span = span;
  while (offset < dw_span || in_access) begin
    offset++;
    @(negedge clk);
    if (idle != 0) begin
      dw_pins(1'b0, 1'b0, 1'b0, RegStatus, 32'h0);
      idle--;
    end else if (!in_access) begin
      dw_pins(1'b1, 1'b0, 1'b0, RegStatus, 32'h0);
    end else begin
      g_die[0].u_apb.penable_o = 1'b1;
    end
    @(posedge clk);
    dw_ready.push_back(g_die[0].s_tready);
    dw_valid.push_back(g_die[0].s_tvalid);
    dw_open.push_back(-1);
    dw_synced.push_back(-1);
    if (in_access) begin
      if (g_die[0].pready !== 1'b1) tb_error("die A: wait state on a STATUS read");
      dw_open[offset-1] = int'(g_die[0].prdata[StatusDetOpen]);
      dw_synced[offset-1] = int'(g_die[0].prdata[StatusSynced]);

      // CTRL.sync: watch until synced is back, then a few cycles more
      if (until_synced) begin
        if (dw_synced[offset-1] == 0) dropped = 1;
        if (dropped && reopen_at == 0 && dw_synced[offset-1] == 1) begin
          reopen_at = offset - 1;
          dw_span = offset + DwWatch;
        end else if (reopen_at == 0 && offset + 2 >= dw_span && dw_span < DwSyncLimit) begin
          dw_span = dw_span + 2;
        end
      end
      in_access = 0;
    end else if (idle == 0 && g_die[0].psel) begin
      in_access = 1;
    end
  end
  @(negedge clk);
  dw_pins(1'b0, 1'b0, 1'b0, RegStatus, 32'h0);
  g_die[0].u_apb.busy = 0;
endtask

// ready per cycle from the write on, with the STATUS reads below it (. where no read describes the cycle)
function automatic string dw_trace();
  string ready_text;
  string open_text;
  string synced_text;
  ready_text = "";
  open_text = "";
  synced_text = "";
  for (int o = 0; o < dw_ready.size(); o++) begin
    ready_text = {ready_text, dw_ready[o] ? "1" : "0"};
    open_text = {open_text, (dw_open[o] < 0) ? "." : ((dw_open[o] == 0) ? "0" : "1")};
    synced_text = {synced_text, (dw_synced[o] < 0) ? "." : ((dw_synced[o] == 0) ? "0" : "1")};
  end
  return $sformatf("ready %s open %s synced %s", ready_text, open_text, synced_text);
endfunction

// CHECKS OF ONE WATCH
// Acceptance must be closed in cycles 1 to closed_to after the write and open in every later one. A ready
// may be high only in a cycle whose STATUS shows acceptance open.
function automatic void dw_judge(input dw_kind_e kind, input int unsigned closed_to, input string text);
  int unsigned closed;
  int unsigned beats;
  int first_wrong;
  int wrong_open;
  string seen;
  closed = 0;
  beats = 0;
  first_wrong = -1;
  wrong_open = -1;
  seen = "";
  for (int o = 1; o < dw_open.size(); o++) begin
    if (dw_ready[o] && dw_valid[o]) beats++;
    if (dw_open[o] < 0) continue;
    if (dw_open[o] == 0) closed = o;
    if (seen.len() < 120) seen = {seen, $sformatf("%0d:%0d%0d ", o, dw_open[o], dw_ready[o])};
    if (first_wrong < 0 && dw_open[o] != ((o <= int'(closed_to)) ? 0 : 1)) begin
      first_wrong = o;
      wrong_open = dw_open[o];
    end
    if (dw_open[o] == 0 && dw_ready[o])
      tb_error($sformatf("die A: %s at cycle %0d: s_axis_tready_o high %0d cycles after the write with STATUS.det_open clear",
                         text, dw_write_at + longint'(o), o));
  end
  for (int o = 1; o <= int'(closed_to) && o < dw_ready.size(); o++)
    if (dw_ready[o])
      tb_error($sformatf("die A: %s at cycle %0d: s_axis_tready_o high %0d cycles after the write, closed for %0d",
                         text, dw_write_at + longint'(o), o, closed_to));
  if (first_wrong >= 0) begin
    dw_failed[kind]++;
    tb_error($sformatf("die A: %s at cycle %0d: STATUS.det_open %0d in cycle %0d after the write, expected closed for %0d (offset:open,ready %s)",
                       text, dw_write_at, wrong_open, first_wrong, closed_to, seen));
  end
  dw_writes[kind]++;
  dw_beats[kind] += beats;
  if (closed > dw_closed_most[kind]) dw_closed_most[kind] = closed;
endfunction

// Synced falls when the sync goes out and acceptance stays closed until it is set again. From then on
// acceptance must be open whenever synced is set.
function automatic void dw_judge_sync(input string text);
  bit dropped;
  int back_at;
  int unsigned closed;
  dropped = 0;
  back_at = -1;
  closed = 0;
  for (int o = 1; o < dw_open.size(); o++) begin
    if (dw_open[o] < 0) continue;
    if (dw_open[o] == 0) closed = o;
    if (dw_synced[o] == 0) begin
      dropped = 1;
      if (dw_open[o] != 0)
        tb_error($sformatf("die A: %s at cycle %0d: STATUS.det_open set with synced clear %0d cycles after the write (ready %0d)",
                           text, dw_write_at, o, dw_ready[o]));
    end else if (dropped) begin
      if (back_at < 0) back_at = o;
      if (dw_open[o] != 1)
        tb_error($sformatf("die A: %s at cycle %0d: STATUS.det_open clear %0d cycles after the write, with synced set again at %0d",
                           text, dw_write_at, o, back_at));
    end
    if (dw_open[o] == 0 && dw_ready[o])
      tb_error($sformatf("die A: %s: s_axis_tready_o high %0d cycles after the write with STATUS.det_open clear",
                         text, o));
  end
  if (!dropped) tb_error($sformatf("die A: %s: STATUS.synced never seen clear after the write", text));
  else if (back_at < 0) tb_error($sformatf("die A: %s: STATUS.synced not set again within %0d cycles", text,
                                           dw_open.size()));
  else if (back_at > int'(dw_sync_longest)) dw_sync_longest = back_at;
  dw_writes[DW_CTRL_SYNC]++;
  if (closed > dw_closed_most[DW_CTRL_SYNC]) dw_closed_most[DW_CTRL_SYNC] = closed;
  for (int o = 1; o < dw_open.size(); o++) if (dw_ready[o] && dw_valid[o]) dw_beats[DW_CTRL_SYNC]++;
endfunction

// ONE WRITE OF EACH KIND
task automatic dw_kind(input dw_kind_e kind, input int unsigned repeat_index, input int unsigned low);
  logic [31:0] ctrl;
  int unsigned phase;
  int unsigned old_n;
  int unsigned new_n;
  int unsigned share;
  string text;
  phase = repeat_index % 2;
  ctrl = det_ctrl(DieA, 1'b1, 1'b0);
  old_n = det_n_set[DieA];
  text = $sformatf("%s %0d", dw_name(kind), repeat_index);
  case (kind)
    DW_CTRL_SAME: begin
      dw_write_watch(RegCtrl, ctrl, phase, DwWatch, 1'b0);
      dw_judge(kind, 0, text);
    end
    DW_CTRL_SYNC: begin
      ctrl[CtrlSync] = 1'b1;
      dw_write_watch(RegCtrl, ctrl, phase, 64, 1'b1);
      dw_judge_sync(text);
    end
    DW_CTRL_OTHER: begin
      // coh_en cleared and set again, each a write of its own
      ctrl[CtrlCohEn] = 1'b0;
      dw_write_watch(RegCtrl, ctrl, phase, DwWatch, 1'b0);
      dw_judge(kind, 0, {text, " coh_en=0"});
      repeat (50) @(posedge clk);
      ctrl[CtrlCohEn] = 1'b1;
      dw_write_watch(RegCtrl, ctrl, phase, DwWatch, 1'b0);
      dw_judge(kind, 0, {text, " coh_en=1"});
    end
    DW_N_RAISE, DW_N_LOWER, DW_N_LOWER_ONE, DW_N_SAME: begin
      if (kind == DW_N_SAME) new_n = old_n;
      else if (kind == DW_N_LOWER_ONE) new_n = old_n - 1;
      else if (kind == DW_N_LOWER) new_n = (repeat_index == 0) ? low : low + $urandom % (old_n - low);
      else new_n = (repeat_index == 0) ? int'(DetNMax) : old_n + 1 + $urandom % (int'(DetNMax) - old_n);
      text = $sformatf("%s DET_N %0d to %0d", text, old_n, new_n);
      dw_write_watch(RegDetN, 32'(new_n), phase, DwWatch + ((new_n < old_n) ? old_n - new_n : 0), 1'b0);
      det_n_set[DieA] = new_n;
      dw_judge(kind, (new_n < old_n) ? old_n - new_n : 0, text);
    end
    DW_SHARE_SAME, DW_SHARE_CHANGE: begin
      share = u_det_ab.share;
      if (kind == DW_SHARE_CHANGE) share = 3 - share;
      text = $sformatf("%s STREAM_SHARE %0d to %0d", text, u_det_ab.share, share);
      dw_write_watch(RegStreamShare, 32'(share), phase, DwWatch, 1'b0);
      dw_judge(kind, 0, text);
    end
    default: ;
  endcase
  if (verbose) $display("cycle %0d: %s written at %0d, %s", cycle, text, dw_write_at, dw_trace());
endtask

// Make room for the N steps. A raise needs N below 64, a lowering needs N above the least value.
task automatic dw_set_n(input int unsigned value);
  logic [31:0] data;
  reg_write(DieA, RegDetN, 32'(value));
  reg_read(DieA, RegDetN, data);
  if (data != value) tb_error($sformatf("die A: DET_N reads %0d after a write of %0d", data, value));
  det_n_set[DieA] = value;
  repeat (int'(DetNMax) + DwGap) @(posedge clk);
endtask

// TEST
// Die A streams at full rate in deterministic mode. Every kind of write is made DwRepeats times in a shuffled
// order, and acceptance is read back around each one. The latency checker holds every flagged beat to the N
// in force at its acceptance, the order and the share.
task automatic test_det_writes(input width_e width);
  bit allowed;
  int unsigned low;
  int unsigned flagged;
  dw_kind_e order[$];
  string kinds_text;
  logic [31:0] data;
  det_wall_start = ag_tb_wall_seconds();
  dw_sync_longest = 0;
  for (int k = 0; k < DwKinds; k++) begin
    dw_writes[k] = 0;
    dw_closed_most[k] = 0;
    dw_beats[k] = 0;
    dw_failed[k] = 0;
    dw_calls[k] = 0;
  end

  det_bring_up(width, 2);
  det_program(DieA, 1'b0, 1'b1, allowed);
  if (!allowed) tb_error($sformatf("x%0d: TRAINED_MIN %0d above 64 on the shortest wire", width_lanes(width),
                                   det_tm[DieA]));
  low = det_n_set[DieA];
  if (low + 2 > int'(DetNMax)) tb_error($sformatf("x%0d: least N %0d leaves no room for steps", width_lanes(width), low));
  det_accept(DieA, int'(DetNMax));
  det_mode(DieA, 1'b1);
  det_open_check(DieA);
  det_traffic(15, 1'b0);
  repeat (2000) @(posedge clk);
  flagged = u_det_ab.accepted_flagged;

  for (int r = 0; r < int'(DwRepeats); r++)
    for (int k = 0; k < int'(DwKinds); k++) order.push_back(dw_kind_e'(k));
  order.shuffle();
  foreach (order[i]) begin
    if (order[i] == DW_N_RAISE && det_n_set[DieA] == int'(DetNMax)) dw_set_n(low);
    if ((order[i] == DW_N_LOWER || order[i] == DW_N_LOWER_ONE) && det_n_set[DieA] <= low + 1)
      dw_set_n(int'(DetNMax));
    dw_kind(order[i], dw_calls[order[i]], low);
    dw_calls[order[i]]++;
    repeat (DwGap + $urandom % DwGap) @(posedge clk);
  end

  // traffic after the last write
  repeat (2000) @(posedge clk);
  reg_read(DieA, RegStatus, data);
  if (!data[StatusDetOpen]) tb_error($sformatf("die A: STATUS.det_open clear after the writes (%08h)", data));
  flagged = u_det_ab.accepted_flagged - flagged;
  det_stop();
  if (u_det_ab.late != 0) tb_error($sformatf("A>B: %0d flagged beats late", u_det_ab.late));
  if (u_det_ab.checked < flagged) tb_error($sformatf("A>B: %0d flagged beats accepted, %0d checked", flagged,
                                                     u_det_ab.checked));
  det_late_check();
  health_check(1);

  kinds_text = "";
  for (int k = 0; k < DwKinds; k++)
    kinds_text = {kinds_text, $sformatf("%s=%0d/%0d/%0d/%0d ", dw_name(dw_kind_e'(k)), dw_writes[k], dw_closed_most[k],
                                       dw_beats[k], dw_failed[k])};
  figures = $sformatf({"x%0d low=%0d trained_min=%0d writes/last_closed/beats/failed %ssync_back=%0d flagged=%0d ",
                       "%s %s wall=%0.1fs"},
                      width_lanes(width), low, det_tm[DieA], kinds_text, dw_sync_longest, flagged, det_figures(),
                      phy_figures(), ag_tb_wall_seconds() - det_wall_start);
endtask
