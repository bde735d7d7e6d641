module ag_tb_time
  import ag_pkg::*;
  import ag_tb_pkg::*;
(
  input logic                          clk_i,
  input logic                          check_i,
  input logic [1:0]                    rst_ni,
  input logic [1:0][StampW-1:0]        time_i,
  input logic [1:0]                    tready_i
);

  localparam int unsigned NumDies = 2;
  localparam int unsigned HistDepth = 4096;   // cycles of time history kept for the stamp check
  localparam int unsigned StepWindow = 400;   // a step follows the sync launch that caused it by at most this
  localparam int unsigned NumOps = 8;
  localparam int unsigned ResetQuiet = 4;     // cycles after rst_ni rises before the count is checked
  localparam int unsigned NumWidths = 3;      // x16, x8, x4

  // CONFIGURATION
  int master_die;                             // die set as time master by the test, -1 for none
  bit armed;                                  // counters must agree
  longint expect_offset;                      // slave minus master while armed
  bit gate_check[NumDies];                    // die in deterministic mode, acceptance checked against sync
  bit stamp_check;                            // launch stamps of control flits checked

  // FIGURES
  longint unsigned checked;                   // armed cycles
  longint worst;                              // largest |slave - master| while armed
  longint unsigned mismatches;
  int unsigned steps[NumDies];
  longint last_step[NumDies];                 // amount of the last step
  longint unsigned last_step_at[NumDies];
  int unsigned ctrl_seen[NumDies][NumOps];    // control flits per sending die and operation
  int unsigned marker_ahead[NumDies][NumOps]; // with a flit-mode marker right before the first word
  int unsigned marker_flit[NumDies][NumOps];  // with the marker one flit earlier
  int unsigned ahead_at[NumWidths][NumOps];   // marker right before, per width of the link
  int unsigned flit_at[NumWidths][NumOps];    // marker one flit before, per width of the link
  int unsigned gap_count[NumDies];            // flit-mode marker spacings seen since the last clear
  int unsigned gap_min[NumDies];
  int unsigned gap_max[NumDies];
  int unsigned stamps_checked;
  int unsigned gate_cycles[NumDies];          // cycles in which acceptance had to stay closed
  int unsigned gate_errors;
  longint unsigned last_sync_at[NumDies];     // tb cycle of the last sync launched by a die
  longint unsigned last_ack_at[NumDies];
  logic [7:0] last_sync_tag[NumDies];
  logic [7:0] last_ack_tag[NumDies];

  // STATE
  longint unsigned now;
  logic [StampW-1:0] hist[NumDies][HistDepth];
  logic [StampW-1:0] time_prev[NumDies];
  int unsigned quiet[NumDies];
  int unsigned ctrl_count[NumDies];
  longint unsigned sync_launch[NumDies][$];   // first words of syncs from a die not yet matched by a step
  longint unsigned step_pending[NumDies][$];  // steps waiting for their sync to be decoded
  longint unsigned gate_pending[NumDies][$];  // cycles of ready high while acceptance had to be closed
  bit link_gap[NumDies];                      // the die left flit mode and the sync after it is not acknowledged
  bit master_gap;                             // the master launched a sync whose acknowledge is not yet seen
  int unsigned mon_markers[NumDies];
  int unsigned marker_session[NumDies];
  longint unsigned marker_at[NumDies];
  bit marker_seen[NumDies];

  initial begin
    master_die = -1;
    armed = 0;
    stamp_check = 0;
    expect_offset = 0;
    checked = 0;
    worst = 0;
    mismatches = 0;
    stamps_checked = 0;
    gate_errors = 0;
    now = 0;
    master_gap = 0;
    for (int d = 0; d < NumDies; d++) begin
      link_gap[d] = 1;
      gate_check[d] = 0;
      steps[d] = 0;
      last_step[d] = 0;
      last_step_at[d] = 0;
      time_prev[d] = '0;
      quiet[d] = 0;
      ctrl_count[d] = 0;
      gate_cycles[d] = 0;
      last_sync_at[d] = 0;
      last_ack_at[d] = 0;
      last_sync_tag[d] = '0;
      last_ack_tag[d] = '0;
      mon_markers[d] = 0;
      marker_session[d] = 0;
      marker_at[d] = 0;
      marker_seen[d] = 0;
      for (int o = 0; o < NumOps; o++) begin
        ctrl_seen[d][o] = 0;
        marker_ahead[d][o] = 0;
        marker_flit[d][o] = 0;
      end
    end
    for (int w = 0; w < NumWidths; w++)
      for (int o = 0; o < NumOps; o++) begin
        ahead_at[w][o] = 0;
        flit_at[w][o] = 0;
      end
    gaps_clear();
  end

  function automatic void time_error(input string msg);
    tb_error($sformatf("time: %s", msg));
  endfunction

  function automatic string die_text(input int unsigned die);
    return (die != 0) ? "B" : "A";
  endfunction

  // CONTROL
  function automatic void arm(input longint offset);
    armed = 1;
    expect_offset = offset;
  endfunction

  function automatic void disarm();
    armed = 0;
  endfunction

  function automatic void gaps_clear();
    for (int d = 0; d < NumDies; d++) begin
      gap_count[d] = 0;
      gap_min[d] = '1;
      gap_max[d] = 0;
    end
  endfunction

  function automatic int unsigned width_index(input int unsigned width);
    return (width == 16) ? 0 : ((width == 8) ? 1 : 2);
  endfunction

  function automatic longint offset_now();
    if (master_die < 0) return longint'(time_i[1] - time_i[0]);
    return longint'(time_i[1-master_die] - time_i[master_die]);
  endfunction

  // CONTROL FLITS ON THE WIRE
  // Read from the wire monitors at the falling edge, after they have decoded a whole flit. The history is
  // kept on the monitor's cycle count, so flit_start indexes it directly.
  function automatic void control_flit(input int unsigned die, input logic [FlitW-1:0] flit,
                                       input longint unsigned start, input int unsigned since_marker,
                                       input longint unsigned mon_now, input int unsigned width);
    logic [7:0] op;
    logic [7:0] tag;
    logic [StampW-1:0] stamp;
    longint unsigned gap;
    int unsigned flit_time;
    op = flit[8*slot_byte(0, 1)+:8];
    tag = flit[8*slot_byte(0, 2)+:8];
    for (int i = 0; i < 8; i++) stamp[8*i+:8] = flit[8*slot_byte(0, 4 + i)+:8];
    if (op > LINK_SYNC_ACK || op == LINK_CREDIT) return;
    ctrl_seen[die][op[2:0]]++;

    // marker position, counted back from the first word
    flit_time = 64 / width;
    gap = longint'(since_marker) - longint'(mon_now - start);
    if (gap == 1) begin
      marker_ahead[die][op[2:0]]++;
      ahead_at[width_index(width)][op[2:0]]++;
    end
    if (gap == longint'(flit_time) + 1) begin
      marker_flit[die][op[2:0]]++;
      flit_at[width_index(width)][op[2:0]]++;
    end

    // launch stamp against the sender's counter in the cycle of the first word
    if (stamp_check && mon_now - start < longint'(HistDepth) - 8) begin
      stamps_checked++;
      if (stamp !== hist[die][start[11:0]])
        time_error($sformatf("die %s %s flit tag %0d: launch stamp %0d, counter %0d in the cycle of its first word (last marker %0d cycles before it)",
                             die_text(die), op_name(op), tag, stamp, hist[die][start[11:0]], gap));
    end

    case (op)
      LINK_SYNC: begin
        last_sync_at[die] = start;
        last_sync_tag[die] = tag;
        sync_launch[die].push_back(start);
        if (master_die >= 0 && int'(die) != master_die)
          time_error($sformatf("die %s sends a sync but die %s is the time master", die_text(die),
                               die_text(master_die)));
        if (int'(die) == master_die) master_gap = 1;
      end
      LINK_SYNC_ACK: begin
        last_ack_at[die] = start;
        last_ack_tag[die] = tag;
        if (master_die >= 0 && int'(die) == master_die)
          time_error($sformatf("die %s, the time master, sends a sync acknowledge", die_text(die)));
        if (master_die >= 0 && int'(die) != master_die) begin
          link_gap[0] = 0;
          link_gap[1] = 0;
          master_gap = 0;
          for (int d = 0; d < NumDies; d++) gate_resolve(d, start);
        end
      end
      default: ;
    endcase
  endfunction

  function automatic string op_name(input logic [7:0] op);
    case (op)
      LINK_PING:     return "ping";
      LINK_ECHO:     return "echo";
      LINK_SYNC:     return "sync";
      LINK_SYNC_ACK: return "sync acknowledge";
      default:       return "control";
    endcase
  endfunction

  // COUNTER CHECKS
  // Only a slave steps, and only after a sync from the other die; every other cycle counts by one.
  function automatic void count_check(input int unsigned die);
    longint amount;
    if (!rst_ni[die]) begin
      quiet[die] = 0;
      sync_launch[1-die].delete();
      step_pending[die].delete();
      if (check_i && time_i[die] !== '0)
        time_error($sformatf("die %s: time_o %0d in reset", die_text(die), time_i[die]));
      return;
    end
    if (quiet[die] < ResetQuiet) begin
      quiet[die]++;
      return;
    end
    if (time_i[die] === time_prev[die] + 1'b1) return;
    amount = longint'(time_i[die] - time_prev[die] - 1'b1);
    steps[die]++;
    last_step[die] = amount;
    last_step_at[die] = now;
    step_pending[die].push_back(now);
  endfunction

  // A step is matched once the monitor has had time to decode every flit launched before it.
  localparam int unsigned DecodeLag = 64;

  function automatic void step_match(input int unsigned die);
    longint unsigned at;
    while (step_pending[die].size() != 0 && now - step_pending[die][0] > longint'(DecodeLag)) begin
      at = step_pending[die].pop_front();
      while (sync_launch[1-die].size() != 0 && sync_launch[1-die][0] + longint'(StepWindow) < at)
        void'(sync_launch[1-die].pop_front());
      if (sync_launch[1-die].size() != 0 && sync_launch[1-die][0] <= at) void'(sync_launch[1-die].pop_front());
      else
        time_error($sformatf("die %s: time_o stepped by %0d at cycle %0d with no sync from die %s launched in the %0d cycles before",
                             die_text(die), last_step[die], at, die_text(1 - die), StepWindow));
    end
  endfunction

  // Ready seen high while acceptance had to be closed is an error unless it came after the acknowledge that
  // ended the closure, which is decoded only once its flit is whole.
  function automatic void gate_resolve(input int unsigned die, input longint unsigned ack_start);
    while (gate_pending[die].size() != 0) begin
      if (gate_pending[die][0] + 2 < ack_start) begin
        gate_errors++;
        if (gate_errors <= 5)
          time_error($sformatf("die %s: s_axis_tready_o high at cycle %0d in deterministic mode, before the sync acknowledge launched at %0d",
                               die_text(die), gate_pending[die][0], ack_start));
      end
      void'(gate_pending[die].pop_front());
    end
  endfunction

  function automatic void final_check();
    for (int d = 0; d < NumDies; d++) begin
      gate_resolve(d, now + 8);
      step_pending[d].delete();
    end
  endfunction

  function automatic void agree_check();
    longint offset;
    longint distance;
    if (!rst_ni[0] || !rst_ni[1]) armed = 0;
    if (!armed || master_die < 0) return;
    offset = offset_now();
    distance = offset - expect_offset;
    if (distance < 0) distance = -distance;
    checked++;
    if ((offset < 0 ? -offset : offset) > worst) worst = (offset < 0) ? -offset : offset;
    if (distance != 0) begin
      mismatches++;
      if (mismatches <= 5 || mismatches % 10000 == 0)
        time_error($sformatf("slave minus master %0d, expected %0d (A %0d, B %0d, %0d such cycles)", offset,
                             expect_offset, time_i[0], time_i[1], mismatches));
    end
  endfunction

  // Deterministic acceptance stays closed from the die's own link loss until the slave has launched its
  // acknowledge, and on the master from the launch of a sync until that acknowledge. A die whose peer has
  // left while it is still up may accept, so the loss is taken from the die's own lanes.
  function automatic void gate_check_cycle(input int unsigned die);
    bit closed;
    if (!gate_check[die] || !rst_ni[die] || master_die < 0) return;
    closed = link_gap[die] || (int'(die) == master_die && master_gap);
    if (!closed) return;
    gate_cycles[die]++;
    // the tail of a packet cut by a cold link-up is taken while the link is down
    if (tready_i[die] && !(model.in_open[die] && model.in_pkt_droppable[die])) gate_pending[die].push_back(now);
  endfunction

  // MARKER SPACING
  // Spacing of flit-mode markers within one flit-mode session, first word to first word
  function automatic void marker_spacing(input int unsigned die, input int unsigned markers,
                                         input int unsigned session, input longint unsigned mon_now);
    longint unsigned gap;
    if (markers == mon_markers[die]) return;
    mon_markers[die] = markers;
    if (marker_seen[die] && session == marker_session[die]) begin
      gap = mon_now - marker_at[die];
      gap_count[die]++;
      if (gap < longint'(gap_min[die])) gap_min[die] = int'(gap);
      if (gap > longint'(gap_max[die])) gap_max[die] = int'(gap);
    end
    marker_seen[die] = 1;
    marker_session[die] = session;
    marker_at[die] = mon_now;
  endfunction

  // SAMPLING
  int unsigned mon_ctrl[NumDies];
  initial for (int d = 0; d < NumDies; d++) mon_ctrl[d] = 0;

  // The cycle count is taken from the monitor, which counts rising edges. A count of falling edges would be
  // one ahead, because the clock starts with a falling edge at time zero.
  always @(negedge clk_i) begin
    now = ag_tb_top.u_mon_ab.now;
    for (int d = 0; d < NumDies; d++) begin
      count_check(d);
      step_match(d);
      hist[d][now[11:0]] = time_prev[d];
    end

    // The monitors decode a whole flit at the rising edge of its last word.
    if (ag_tb_top.u_mon_ab.kinds[FLIT_CONTROL] != mon_ctrl[0]) begin
      mon_ctrl[0] = ag_tb_top.u_mon_ab.kinds[FLIT_CONTROL];
      control_flit(0, ag_tb_top.u_mon_ab.flit, ag_tb_top.u_mon_ab.flit_start, ag_tb_top.u_mon_ab.since_marker,
                   ag_tb_top.u_mon_ab.now, ag_tb_top.u_mon_ab.width);
    end
    if (ag_tb_top.u_mon_ba.kinds[FLIT_CONTROL] != mon_ctrl[1]) begin
      mon_ctrl[1] = ag_tb_top.u_mon_ba.kinds[FLIT_CONTROL];
      control_flit(1, ag_tb_top.u_mon_ba.flit, ag_tb_top.u_mon_ba.flit_start, ag_tb_top.u_mon_ba.since_marker,
                   ag_tb_top.u_mon_ba.now, ag_tb_top.u_mon_ba.width);
    end
    marker_spacing(0, ag_tb_top.u_mon_ab.flit_markers, ag_tb_top.u_mon_ab.sessions, ag_tb_top.u_mon_ab.now);
    marker_spacing(1, ag_tb_top.u_mon_ba.flit_markers, ag_tb_top.u_mon_ba.sessions, ag_tb_top.u_mon_ba.now);
    if (!rst_ni[0] || ag_tb_top.u_mon_ab.off_flit > 8) link_gap[0] = 1;
    if (!rst_ni[1] || ag_tb_top.u_mon_ba.off_flit > 8) link_gap[1] = 1;
    if (link_gap[0] || link_gap[1]) master_gap = 0;

    agree_check();
    for (int d = 0; d < NumDies; d++) gate_check_cycle(d);
    for (int d = 0; d < NumDies; d++) time_prev[d] = time_i[d];
  end

  // FIGURES
  function automatic string summary();
    return $sformatf("worst_diff=%0d checked=%0d steps A=%0d B=%0d stamps=%0d", worst, checked, steps[0], steps[1],
                     stamps_checked);
  endfunction

endmodule
