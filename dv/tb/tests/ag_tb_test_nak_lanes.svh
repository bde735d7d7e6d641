// NAK WORDS WITH WRONG LANES
// One payload flit A>B at a time is corrupted, and the first nak word die B sends for it has bits flipped on
// chosen logical lanes. The same bit flipped in the sequence and in the check byte gives a lane that names a
// later flit of the window with a right check byte. A word with the lost sequence on more than half of the
// lanes names it, so the replay from the lost flit starts by RTT.rtt + 8 cycles after the nak decision. Any
// other word is ignored and repeated by the header naks and the nak timer, which allows NAK_TIMER cycles more.
// No replay may start from another sequence.
localparam int unsigned NakLaneRounds = 3;      // per lane pattern
localparam int unsigned NakLaneSettle = 3000;   // cycles from the replay to the next corrupted flit
localparam int unsigned NakLaneAhead = 3;       // flits between the next new one and the corrupted one

// lane patterns of the flipped nak word
localparam int unsigned NakLaneOne = 0;         // logical lane 0 names a later flit, the rest are right
localparam int unsigned NakLaneHalf = 1;        // the lower half names a later flit, the upper half is right
localparam int unsigned NakLaneFew = 2;         // lane 0 names a later flit, only the last lane is right
localparam int unsigned NakLanePatterns = 3;

function automatic string nak_lane_text(input int unsigned pattern);
  case (pattern)
    NakLaneOne:  return "lane 0 wrong";
    NakLaneHalf: return "half the lanes wrong";
    default:     return "one lane right";
  endcase
endfunction

function automatic logic [MaxActive-1:0][LaneW-1:0] nak_lane_masks(input int unsigned pattern,
                                                                    input int unsigned lanes,
                                                                    input int unsigned flip_bit);
  logic [MaxActive-1:0][LaneW-1:0] masks;
  logic [LaneW-1:0] pair;
  logic [LaneW-1:0] sequence_only;
  pair = (LaneW'(1) << (8 + flip_bit)) | (LaneW'(1) << flip_bit);
  sequence_only = LaneW'(1) << (8 + flip_bit);
  masks = '0;
  masks[0] = pair;
  for (int l = 1; l < int'(lanes); l++) begin
    if (pattern == NakLaneHalf && l < int'(lanes) / 2) masks[l] = pair;
    if (pattern == NakLaneFew && l < int'(lanes) - 1) masks[l] = sequence_only;
  end
  return masks;
endfunction

function automatic int unsigned nak_lanes_right(input int unsigned pattern, input int unsigned lanes);
  case (pattern)
    NakLaneOne:  return lanes - 1;
    NakLaneHalf: return lanes / 2;
    default:     return 1;
  endcase
endfunction

// One corrupted flit and its flipped nak word. Returns the cycles from the nak decision to the first resent word.
task automatic nak_lane_event(input width_e width, input int unsigned flip_bit, input int unsigned pattern,
                              input int unsigned nak_timer, output int resend_after);
  logic [SeqW-1:0] lost;
  logic [SeqW-1:0] named;
  int unsigned prior_errors;
  int unsigned prior_flips;
  int unsigned prior_restarts;
  longint unsigned start;
  longint unsigned error_at;
  longint unsigned reveal_at;
  longint unsigned decision;
  longint unsigned resent_at;
  longint unsigned acked_at;
  logic [SeqW-1:0] ahead;
  int bound;
  int restart;
  string what;
  resend_after = -1;

  // the flipped bit is clear in the lost sequence, so the wrong lanes name a flit after it
  lost = u_mon_ab.new_seq + SeqW'(NakLaneAhead);
  while (lost[flip_bit]) lost++;
  named = lost | (SeqW'(1) << flip_bit);
  what = $sformatf("%s, lost flit %0d, wrong lanes name %0d, %0d of %0d lanes right", nak_lane_text(pattern), lost,
                   named, nak_lanes_right(pattern, width_lanes(width)), width_lanes(width));
  prior_errors = u_phy.flit_errors[0].size();
  prior_flips = u_phy.flips[1].size();
  prior_restarts = u_mon_ab.restart_log.size();
  u_phy.flip_next_control(1, CodeNak, int'(lost), nak_lane_masks(pattern, width_lanes(width), flip_bit), 1);
  u_phy.corrupt_next(0, int'(FLIT_PAYLOAD), int'(lost), 1);

  start = cycle;
  while (u_phy.flit_errors[0].size() == prior_errors && cycle - start < 5000) @(posedge clk);
  if (u_phy.flit_errors[0].size() == prior_errors) begin
    tb_error($sformatf("%s: payload flit %0d never sent", what, lost));
    u_phy.target_left[0] = 0;
    u_phy.flip_left[1] = 0;
    return;
  end
  error_at = u_phy.flit_errors[0][prior_errors].at;

  // decision as in the replay start bound, from the first flit after the lost one on A's lanes
  bound = int'(rtt[0][15:0]) + int'(ReplayStartMargin);
  if (2 * nak_lanes_right(pattern, width_lanes(width)) <= width_lanes(width)) bound += int'(nak_timer);
  reveal_at = 0;
  while (reveal_at == 0 && cycle - error_at < 1000) begin
    @(posedge clk);
    foreach (u_mon_ab.start_log[i])
      if (u_mon_ab.start_log[i].at > error_at) begin
        reveal_at = u_mon_ab.start_log[i].at;
        break;
      end
  end
  if (reveal_at == 0) begin
    tb_error($sformatf("%s: no flit on A's lanes after the lost one", what));
    return;
  end
  decision = reveal_at + longint'(rtt[0][31:16]) + longint'(flit_cycles(width)) + 2;

  // first replay after the loss
  restart = -1;
  while (restart < 0 && cycle < decision + longint'(bound) + 1000) begin
    @(posedge clk);
    for (int i = prior_restarts; i < u_mon_ab.restart_log.size(); i++)
      if (u_mon_ab.restart_log[i].back && u_mon_ab.restart_log[i].at > error_at) begin
        restart = i;
        break;
      end
  end
  if (u_phy.flips[1].size() == prior_flips) begin
    tb_error($sformatf("%s: die B sent no nak word naming the lost flit", what));
    u_phy.flip_left[1] = 0;
    return;
  end
  if (restart < 0) begin
    tb_error($sformatf("%s: no replay on A's lanes within %0d cycles of the nak decision", what, bound + 1000));
    return;
  end
  if (u_mon_ab.restart_log[restart].seq != lost) begin
    tb_error($sformatf("%s: die A replays from %0d, %0d cycles after the nak decision", what,
                       u_mon_ab.restart_log[restart].seq,
                       longint'(u_mon_ab.restart_log[restart].at) - longint'(decision)));
    return;
  end
  resent_at = u_mon_ab.restart_log[restart].at;
  resend_after = int'(longint'(resent_at) - longint'(decision));
  if (resend_after > bound)
    tb_error($sformatf("%s: first resent word %0d cycles after the nak decision, bound %0d", what, resend_after,
                       bound));

  // die B takes the lost flit and no replay starts from another sequence
  acked_at = 0;
  repeat (NakLaneSettle) begin
    @(posedge clk);
    ahead = SeqW'(u_mon_ba.ack_seq_last - lost);
    if (acked_at == 0 && u_mon_ba.ack_seen && ahead != '0 && int'(ahead) <= int'(ReplayWindowFlits)) acked_at = cycle;
  end
  for (int i = restart + 1; i < u_mon_ab.restart_log.size(); i++)
    if (u_mon_ab.restart_log[i].back && u_mon_ab.restart_log[i].seq != lost)
      tb_error($sformatf("%s: die A replays from %0d after the replay from the lost flit", what,
                         u_mon_ab.restart_log[i].seq));
  if (acked_at == 0)
    tb_error($sformatf("%s: die B does not acknowledge the lost flit within %0d cycles of the replay", what,
                       NakLaneSettle));
  if (verbose)
    $display("cycle %0d: %s, decision %0d, resent after %0d, acknowledged at %0d", cycle, what, decision,
             resend_after, acked_at);
endtask

task automatic test_nak_lanes(input width_e width, input int unsigned delay, input int unsigned flip_bit);
  logic [31:0] nak_timer;
  replay_counts_t counts[NumDies];
  int resend_after;
  int worst[NakLanePatterns];
  int unsigned events;
  int only;
  if (!$value$plusargs("nak_pattern=%d", only)) only = -1;
  bring_up_wire(width, delay, 0);
  check_link_shape(width_lanes(width));
  reg_read(DieB, RegNakTimer, nak_timer);
  traffic(1, 1, 100, 100, 30, 1);
  repeat (1000) @(posedge clk);

  events = 0;
  for (int p = 0; p < NakLanePatterns; p++) begin
    worst[p] = -1;
    if (only >= 0 && p != only) continue;
    for (int round = 0; round < NakLaneRounds; round++) begin
      nak_lane_event(width, flip_bit, p, nak_timer, resend_after);
      if (resend_after > worst[p]) worst[p] = resend_after;
      events++;
    end
  end

  drain(40000);
  for (int d = 0; d < NumDies; d++) read_replay_counts(d, counts[d]);
  check_replay_counts(counts);
  for (int d = 0; d < NumDies; d++) begin
    if (counts[d].timeout != 0) tb_error($sformatf("die %s: %0d replay timeouts", die_name(d), counts[d].timeout));
    if (counts[d].retrain != 0) tb_error($sformatf("die %s: %0d retrains", die_name(d), counts[d].retrain));
  end
  if (counts[DieB].crc != injected_all(0) || counts[DieA].crc != 0)
    tb_error($sformatf("CNT_CRC A=%0d B=%0d, %0d flits corrupted towards B and none towards A", counts[DieA].crc,
                       counts[DieB].crc, injected_all(0)));
  if (u_phy.flips[1].size() != events)
    tb_error($sformatf("%0d nak words flipped for %0d lost flits", u_phy.flips[1].size(), events));
  health_check(0);
  figures = $sformatf({"width=x%0d wire=%0d flip_bit=%0d rtt=%0d nak_timer=%0d events=%0d worst resend after the ",
                       "decision: one=%0d half=%0d few=%0d %s %s %s"}, width_lanes(width), delay, flip_bit,
                      rtt[0][15:0], nak_timer, events, worst[NakLaneOne], worst[NakLaneHalf], worst[NakLaneFew],
                      counts_text("A", counts[DieA]), counts_text("B", counts[DieB]), traffic_figures());
endtask
