module ag_tb_mon
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic [NumLanes-1:0][LaneW-1:0] lane_i,
  input logic [NumCreditCodes-1:0]      delivered_i   // credit codes of the messages the sending die delivered
);

  typedef enum int {
    MON_OFF,
    MON_PATTERN,
    MON_ALIGN,
    MON_FLIT
  } mon_mode_e;

  // STATE
  mon_mode_e mode;
  int unsigned width;                          // active lanes from the last marker
  logic [NumLanes-1:0] active;
  int unsigned phys[MaxActive];                // logical to physical
  logic [ScrW-1:0] scr[MaxActive];
  bit marker_valid;
  logic [6:0] marker_count;
  int unsigned since_marker;
  int unsigned flit_words;                     // data cycles of the flit collected so far
  logic [FlitW-1:0] flit;
  bit seq_valid;
  logic [SeqW-1:0] next_seq;
  bit session_nak;
  int unsigned pattern_pos[NumLanes];
  logic [ScrW-1:0] pattern_scr[NumLanes];
  int unsigned pattern_pending[NumLanes];
  int unsigned full_run;
  bit bad_pending;                             // last flit failed CRC, judged by what follows
  string bad_text;
  bit bad_seq_valid;
  logic [SeqW-1:0] bad_seq;

  // FIGURES
  int unsigned flits;
  int unsigned kinds[4];
  int unsigned crc_good;
  int unsigned crc_bad;
  int unsigned msgs_per_flit[16];
  int unsigned msgs_class[16];
  int unsigned max_msgs;
  int unsigned max_full_run;                   // back-to-back flits at the message cap
  int unsigned full_flits;
  int unsigned markers;
  int unsigned flit_markers;
  int unsigned naks;
  int unsigned cut_flits;
  int unsigned sessions;                       // flit-mode starts
  int unsigned session_width;
  logic [NumLanes-1:0] session_lanes;
  int first_seq;                               // first payload sequence of the session, -1 before
  int prev_next_seq;                           // next payload sequence when the previous session ended
  bit exit_cut;                                // the last exit from flit mode cut a flit
  bit prev_exit_cut;                           // the same, seen from the current session
  int unsigned off_flit;                       // cycles since the lanes last carried flits
  int unsigned payload_flits;
  int unsigned up_flits;
  int unsigned pattern_blocks;
  int unsigned pattern_errors;
  int unsigned align_words;

  initial begin
    mode = MON_OFF;
    width = 0;
    active = '0;
    marker_valid = 0;
    marker_count = '0;
    since_marker = 0;
    flit_words = 0;
    flit = '0;
    seq_valid = 0;
    next_seq = '0;
    session_nak = 0;
    full_run = 0;
    bad_pending = 0;
    bad_text = "";
    bad_seq_valid = 0;
    bad_seq = '0;
    flits = 0;
    crc_good = 0;
    crc_bad = 0;
    max_msgs = 0;
    max_full_run = 0;
    full_flits = 0;
    markers = 0;
    flit_markers = 0;
    naks = 0;
    cut_flits = 0;
    sessions = 0;
    session_width = 0;
    session_lanes = '0;
    first_seq = -1;
    prev_next_seq = -1;
    exit_cut = 0;
    prev_exit_cut = 0;
    off_flit = 1000;
    payload_flits = 0;
    up_flits = 0;
    pattern_blocks = 0;
    pattern_errors = 0;
    align_words = 0;
    for (int i = 0; i < 4; i++) kinds[i] = 0;
    for (int i = 0; i < 16; i++) begin
      msgs_per_flit[i] = 0;
      msgs_class[i] = 0;
    end
    for (int p = 0; p < NumLanes; p++) begin
      pattern_pos[p] = 0;
      pattern_scr[p] = '0;
      pattern_pending[p] = 0;
    end
    for (int l = 0; l < MaxActive; l++) begin
      phys[l] = 0;
      scr[l] = '0;
    end
  end

  function automatic void mon_error(input string msg);
    tb_error($sformatf("wire %s: %s", dir_name(Dir), msg));
  endfunction

  function automatic logic [7:0] flit_byte(input int unsigned index);
    return flit[8*index+:8];
  endfunction

  function automatic int unsigned width_cap(input int unsigned lanes);
    return (lanes == 16) ? 4 : ((lanes == 8) ? 8 : 15);
  endfunction

  function automatic int unsigned msg_cap();
    return width_cap(width);
  endfunction

  // message length rules per class
  function automatic bit length_ok(input logic [3:0] cls, input logic [2:0] len);
    case (cls)
      CLS_AW, CLS_AR, CLS_B, CLS_LINK: return len == 3'd1;
      CLS_W, CLS_R, CLS_STREAM:        return len == 3'd5;
      CLS_CREQ, CLS_CSNP, CLS_CRSP:    return len == 3'd1 || len == 3'd5;
      default:                         return 0;
    endcase
  endfunction

  // REPLAY CHECKS
  // The sender numbers new payload flits without a gap and keeps up to ReplayWindow of them unacked. A
  // payload flit behind the next new sequence is a replay and must repeat the original, apart from the ack
  // fields, the up flag and the CRCs, which are regenerated on every send.
  localparam int unsigned ReplayWindow = 32;
  localparam int unsigned SeqSpace = 256;
  localparam int unsigned PackImages = 2;

  typedef struct {
    longint unsigned at;                       // cycle of the first word on the lanes
    logic [SeqW-1:0] seq;
    bit back;                                  // the sequence went backwards
  } restart_t;

  typedef struct {
    longint unsigned at;
    logic [SeqW-1:0] seq;
  } seq_event_t;

  longint unsigned now;
  longint unsigned flit_start;
  int unsigned epoch;                          // value of tb_cold_epoch at the session start
  int unsigned linkups;                        // value of tb_cold_linkups at the last flit
  bit new_valid;
  logic [SeqW-1:0] new_seq;                    // sequence of the next new payload flit
  bit last_valid;
  logic [SeqW-1:0] last_seq;                   // last payload flit on the wire
  logic [FlitW-1:0] sent_flit[SeqSpace];
  bit sent_known[SeqSpace];
  bit sent_cut[SeqSpace];                      // numbered but cut, counted at its first whole copy
  longint unsigned sent_at[SeqSpace];          // first word of the latest copy
  logic [FlitW-1:0] replay_mask;
  int unsigned new_flits;
  int unsigned replayed_flits;
  int unsigned restarts;
  int unsigned nak_headers;
  int unsigned credit_returns[16];
  int unsigned msgs_new[16];
  restart_t restart_log[$];
  seq_event_t nak_log[$];                      // nak words on these lanes
  seq_event_t nak_header_log[$];               // first header of each nak run
  longint unsigned flagged_at[$];              // first word of each new flit with flagged stream beats
  logic [31:0] flagged_due[$];                 // due time of each such beat, one entry per beat
  bit prev_nak;
  bit pace_valid;
  longint unsigned pace_start;
  int unsigned pace_msgs;
  int unsigned max_replay_msgs;
  int unsigned wide_replays;                   // replayed flits holding more messages than the width allows
  int unsigned replay_wraps;                   // replays that ran from sequence 255 to 0
  logic [SeqW-1:0] last_wrap_seq;
  bit last_new;                                // the last payload flit was new, not a replay
  logic [31:0] cut_header;                     // header and words of the last flit cut at an exit
  int unsigned cut_words;
  bit unseen_ok;                               // a flit numbered before the last exit may not have been seen
  int unsigned packed_left;                    // new flits after the link-up that may come from the old images
  int unsigned packed_cap;                     // largest cap those flits may have been packed under
  seq_event_t start_log[$];                    // first words of the last good flits
  int unsigned start_kind[$];
  logic [SeqW-1:0] prev_nak_seq;
  logic [SeqW-1:0] ack_seq_last;
  longint unsigned ack_at_last;                // first word of the flit that carried it
  bit ack_seen;

  // link-up restart
  int unsigned up_cold_mark;                   // tb_cold_linkups at the session start
  bit up_seen;                                 // the up flag has appeared in this session
  bit up_open;                                 // up flag seen, no payload flit yet
  bit up_known;                                // a link-up message had reached the die
  bit up_held;                                 // its sequence lies in the replay window
  logic [SeqW-1:0] up_expected;                // the peer's expected sequence from it
  logic [SeqW-1:0] up_next_new;                // next new sequence on the wire at the up flag
  longint unsigned up_at;                      // first word of the first flit with the up flag
  int unsigned up_wrong;                       // idle and control flits naming another sequence
  string up_wrong_text;
  bit up_payload;
  logic [SeqW-1:0] up_payload_seq;
  int unsigned up_payload_flit;
  int unsigned warm_linkups;                   // warm link-ups judged by the rule
  int unsigned warm_restarts;                  // of them with the expected sequence behind the next new one
  longint unsigned up_log[$];                  // first word of the first flit with the up flag, per session

  initial begin
    now = 0;
    flit_start = 0;
    epoch = 0;
    linkups = 0;
    new_valid = 0;
    new_seq = '0;
    last_valid = 0;
    last_seq = '0;
    new_flits = 0;
    replayed_flits = 0;
    restarts = 0;
    nak_headers = 0;
    prev_nak = 0;
    prev_nak_seq = '0;
    pace_valid = 0;
    pace_start = 0;
    pace_msgs = 0;
    max_replay_msgs = 0;
    wide_replays = 0;
    replay_wraps = 0;
    last_wrap_seq = '0;
    last_new = 1;
    unseen_ok = 0;
    packed_left = 0;
    packed_cap = 0;
    cut_header = '0;
    cut_words = 0;
    ack_seq_last = '0;
    ack_at_last = 0;
    ack_seen = 0;
    up_cold_mark = 0;
    up_seen = 0;
    up_open = 0;
    up_known = 0;
    up_held = 0;
    up_expected = '0;
    up_next_new = '0;
    up_at = 0;
    up_wrong = 0;
    up_wrong_text = "";
    up_payload = 0;
    up_payload_seq = '0;
    up_payload_flit = 0;
    warm_linkups = 0;
    warm_restarts = 0;
    for (int i = 0; i < 16; i++) begin
      credit_returns[i] = 0;
      msgs_new[i] = 0;
      tb_msgs_new[Dir][i] = 0;
      tb_credits_back[Dir][i] = 0;
    end
    for (int i = 0; i < SeqSpace; i++) begin
      sent_known[i] = 0;
      sent_cut[i] = 0;
      sent_at[i] = 0;
    end
    replay_mask = '1;
    replay_mask[8*1+:8] = '0;
    replay_mask[8*2+:4] = '0;
    replay_mask[8*SlotMapByte+30] = 1'b0;
    replay_mask[8*Crc0Byte+:32] = '0;
    replay_mask[8*Crc1Byte+:32] = '0;
  end

  // A cold link-up restarts the numbering and the credit counts of this direction. A die reset is taken at
  // the next flit-mode start, and a cold link-up message on the sideband at the next flit, which comes before
  // any payload flit of the new link.
  function automatic void replay_session();
    pace_valid = 0;
    unseen_ok = 1;
    // The packer keeps both its images across a warm retrain and sends them as the first two new flits. Either
    // may have been packed at an earlier width, and the closed one can be within the new cap (slots full)
    // while the open one behind it is over.
    if (new_valid) begin
      if (packed_left == 0) packed_cap = 0;
      if (width_cap(session_width) > packed_cap) packed_cap = width_cap(session_width);
      packed_left = PackImages;
    end
    if (epoch == tb_cold_epoch) return;
    epoch = tb_cold_epoch;
    replay_restart();
  endfunction

  function automatic void replay_linkup();
    if (linkups == tb_cold_linkups) return;
    linkups = tb_cold_linkups;
    replay_restart();
  endfunction

  function automatic void replay_restart();
    new_valid = 0;
    last_valid = 0;
    prev_nak = 0;
    ack_seen = 0;
    for (int i = 0; i < SeqSpace; i++) begin
      sent_known[i] = 0;
      sent_cut[i] = 0;
    end
    for (int c = 0; c < 16; c++) begin
      tb_msgs_new[Dir][c] = 0;
      tb_credits_back[Dir][c] = 0;
    end
    owed_restart();
  endfunction

  function automatic int unsigned seq_behind(input logic [SeqW-1:0] seq);
    return int'(SeqW'(new_seq - seq));
  endfunction

  // Messages and credit returns of a payload flit, counted at its first whole copy, by credit code: codes 0
  // to 8 count the heads of classes 0 to 8, and codes 9 to 11 the coherence messages with data.
  localparam int unsigned CohDataCode = 3;     // code of class c plus 3 for its data credits

  // PICK GAPS
  // messages of other classes between two messages of one class, in the first whole copy of each flit
  int unsigned gap_others[16];
  int unsigned gap_max[16];
  bit gap_seen[16];

  initial gap_restart();

  function automatic void gap_restart();
    for (int c = 0; c < 16; c++) begin
      gap_others[c] = 0;
      gap_max[c] = 0;
      gap_seen[c] = 0;
    end
  endfunction

  function automatic void gap_note(input logic [3:0] cls);
    for (int c = 0; c < 16; c++) if (c != int'(cls)) gap_others[c]++;
    if (gap_seen[cls] && gap_others[cls] > gap_max[cls]) gap_max[cls] = gap_others[cls];
    gap_seen[cls] = 1;
    gap_others[cls] = 0;
  endfunction

  function automatic void count_flit(input flit_hdr_t hdr, input int unsigned head_slot[$], input bit fresh);
    logic [7:0] head;
    logic [7:0] count;
    int unsigned link_count[NumCreditCodes];
    bit link_seen;
    link_seen = 0;
    for (int k = 0; k < NumCreditCodes; k++) link_count[k] = 0;
    for (int i = 0; i < head_slot.size(); i++) begin
      head = flit_byte(slot_byte(head_slot[i], 0));
      if (head[3:0] == CLS_LINK) begin
        link_seen = 1;
        for (int k = 0; k < NumCreditCodes; k++) begin
          count = flit_byte(slot_byte(head_slot[i], 2 + k));
          link_count[k] += int'(count);
          add_credit(k, int'(count));
        end
      end else begin
        gap_note(head[3:0]);
        msgs_new[head[3:0]]++;
        tb_msgs_new[Dir][head[3:0]]++;
        if (head[3:0] >= CLS_CREQ && head[3:0] <= CLS_CRSP && head[6:4] == LenData) begin
          msgs_new[int'(head[3:0])+CohDataCode]++;
          tb_msgs_new[Dir][int'(head[3:0])+CohDataCode]++;
        end
      end
    end
    if (hdr.credit_count != 0) add_credit(int'(hdr.credit_class), int'(hdr.credit_count));
    header_note(hdr, link_count, fresh);
    if (link_seen) owed_verify(hdr, link_count);
    header_code[1] = header_code[0];
    header_count[1] = header_count[0];
    header_code[0] = int'(hdr.credit_class);
    header_count[0] = int'(hdr.credit_count);
  endfunction

  // credits returned on a code never exceed the messages sent the other way that owe them
  function automatic void add_credit(input int unsigned cls, input int unsigned count);
    if (count == 0) return;
    credit_returns[cls] += count;
    tb_credits_back[Dir][cls] += count;
    if (tb_credits_back[Dir][cls] > tb_msgs_new[1-Dir][cls])
      mon_error($sformatf("flit %0d: %0d credits of class %0d returned in all, only %0d messages of it were sent",
                          flits, tb_credits_back[Dir][cls], cls, tb_msgs_new[1-Dir][cls]));
  endfunction

  // OWED CREDITS
  // The sending die owes one credit on a code for every message its ports deliver. A credit link message
  // carries every counter in full, less at most the header return on offer when it is picked. A return it
  // leaves out stays on offer until a payload flit takes it, at the latest the link message's own flit. The
  // returns of the earlier flits and the header and link messages of this one therefore cover every message
  // delivered before the link message was made.
  //
  // Make time. The link message goes into the flit being packed, or opens the next one when that closes
  // first. That flit can wait behind a closed flit, the flit on the lanes and a control flit, so the launch
  // comes at most four flit times and the transmit pipeline after the pick. We allow 16 cycles for the
  // pipeline and control words. A port delivers a message only after it has been read out of the receive
  // buffer, so the deliveries up to that lag before the launch were owed when the link message was made.
  //
  // Pairs. A coherence message with data owes on its class code and on that code plus 3 when it is read out,
  // and a class is read out in the order its port delivers. The returns up to a link message on the two codes
  // must therefore fit one prefix of the class's messages. The flit's own header and the headers of the two
  // flits before may have been formed after the pick and add to either code, so each code gets that much
  // slack below. This needs no bound on the make time.
  localparam int unsigned OwedHistory = 256;
  localparam int unsigned OwedFlits = 4;
  localparam int unsigned OwedPipe = 16;
  localparam int unsigned OwedShown = 8;         // failures reported in full
  localparam int unsigned OwedMost = 255;        // a larger counter is carried in part
  localparam int unsigned NumCohClasses = 3;

  typedef struct {
    longint unsigned at;
    int unsigned flit;
    int unsigned cls;                              // coherence class, 0 to 2
    int unsigned head_low;
    int unsigned head_high;
    int unsigned data_low;
    int unsigned data_high;
  } owed_pair_t;

  bit owed_check;
  int unsigned delivered_count[NumCreditCodes];
  int unsigned delivered_log[OwedHistory][NumCreditCodes];   // delivered_count at the end of each cycle
  int unsigned owed_messages;                     // link messages checked
  int unsigned owed_failures;
  int unsigned owed_largest[NumCreditCodes];      // largest count a link message carried per code
  int unsigned owed_urgency[NumCreditCodes];      // count that makes a link message urgent, 0 when unknown
  int unsigned pair_data[NumCohClasses][$];       // data messages among the first n of a coherence class
  owed_pair_t pair_wait[$];                       // pair checks waiting for the class's deliveries
  int unsigned pair_checked;
  int unsigned header_code[2];                    // headers of the last two new payload flits, latest first
  int unsigned header_count[2];
  int unsigned owed_urgent;                       // link messages carrying at least that count on a code

  initial begin
    owed_check = 0;
    owed_messages = 0;
    owed_failures = 0;
    owed_urgent = 0;
    pair_checked = 0;
    for (int k = 0; k < NumCreditCodes; k++) owed_urgency[k] = 0;
    owed_restart();
  end

  function automatic void owed_restart();
    for (int k = 0; k < NumCreditCodes; k++) begin
      delivered_count[k] = 0;
      owed_largest[k] = 0;
      for (int t = 0; t < OwedHistory; t++) delivered_log[t][k] = 0;
    end
    for (int c = 0; c < NumCohClasses; c++) begin
      pair_data[c].delete();
      pair_data[c].push_back(0);
    end
    pair_wait.delete();
    for (int i = 0; i < 2; i++) begin
      header_code[i] = 0;
      header_count[i] = 0;
    end
    header_restart();
  endfunction

  function automatic int unsigned owed_slot(input longint unsigned at);
    return int'(at % longint'(OwedHistory));
  endfunction

  function automatic void owed_deliver(input logic [NumCreditCodes-1:0] codes);
    int unsigned head;
    int unsigned data;
    for (int k = 0; k < NumCreditCodes; k++) begin
      if (codes[k]) delivered_count[k]++;
      delivered_log[owed_slot(now)][k] = delivered_count[k];
    end
    for (int c = 0; c < NumCohClasses; c++)
      if (codes[int'(CLS_CREQ)+c]) pair_data[c].push_back(pair_data[c][$] + int'(codes[int'(CLS_CREQ)+c+CohDataCode]));

    // pair checks whose messages have all been delivered
    for (int i = pair_wait.size() - 1; i >= 0; i--) begin
      if (pair_wait[i].head_high >= pair_data[pair_wait[i].cls].size()) continue;
      pair_checked++;
      head = pair_wait[i].head_high;
      data = pair_data[pair_wait[i].cls][head];
      if (data < pair_wait[i].data_low)
        mon_error($sformatf({"flit %0d at cycle %0d: link message returns up to %0d head credits of coherence class ",
                             "%0d, whose first %0d messages hold %0d with data, but at least %0d of its data credits"},
                            pair_wait[i].flit, pair_wait[i].at, head, int'(CLS_CREQ) + pair_wait[i].cls, head, data,
                            pair_wait[i].data_low));
      head = pair_wait[i].head_low;
      data = pair_data[pair_wait[i].cls][head];
      if (data > pair_wait[i].data_high)
        mon_error($sformatf({"flit %0d at cycle %0d: link message returns up to %0d data credits of coherence class ",
                             "%0d, but at least %0d of its head credits, and its first %0d messages hold %0d ",
                             "with data"},
                            pair_wait[i].flit, pair_wait[i].at, pair_wait[i].data_high, int'(CLS_CREQ) +
                            pair_wait[i].cls, head, head, data));
      pair_wait.delete(i);
    end
  endfunction

  function automatic int unsigned owed_lag();
    return OwedFlits * 4 * (16 / width) + OwedPipe;
  endfunction

  function automatic void owed_verify(input flit_hdr_t hdr, input int unsigned link_count[NumCreditCodes]);
    longint unsigned cutoff;
    int unsigned least[NumCreditCodes];
    int unsigned back[NumCreditCodes];
    int unsigned header[NumCreditCodes];
    string counts;
    bit short;
    for (int k = 0; k < NumCreditCodes; k++)
      if (link_count[k] > owed_largest[k]) owed_largest[k] = link_count[k];
    if (!owed_check) return;
    owed_messages++;
    for (int k = 0; k < NumCreditCodes; k++)
      if (owed_urgency[k] != 0 && link_count[k] >= owed_urgency[k]) begin
        owed_urgent++;
        break;
      end

    cutoff = (flit_start > longint'(owed_lag())) ? flit_start - longint'(owed_lag()) : 0;
    counts = "";
    short = 0;
    for (int k = 0; k < NumCreditCodes; k++) begin
      least[k] = (cutoff == 0) ? 0 : delivered_log[owed_slot(cutoff)][k];
      header[k] = (hdr.credit_count != 0 && int'(hdr.credit_class) == k) ? int'(hdr.credit_count) : 0;
      back[k] = tb_credits_back[Dir][k];
      counts = {counts, $sformatf("%s%0d", (k == 0) ? "" : ",", link_count[k])};
      if (back[k] < least[k] && link_count[k] < OwedMost) short = 1;
    end

    // head and data codes of each coherence class, checked once the class has delivered enough
    for (int c = 0; c < NumCohClasses; c++) begin
      int unsigned head_code;
      int unsigned data_code;
      int unsigned head_slack;
      int unsigned data_slack;
      head_code = int'(CLS_CREQ) + c;
      data_code = head_code + CohDataCode;
      if (link_count[head_code] >= OwedMost || link_count[data_code] >= OwedMost) continue;
      head_slack = header[head_code];
      data_slack = header[data_code];
      for (int i = 0; i < 2; i++) begin
        if (header_code[i] == head_code) head_slack += header_count[i];
        if (header_code[i] == data_code) data_slack += header_count[i];
      end
      pair_wait.push_back('{at: flit_start, flit: flits, cls: c,
                            head_low: (back[head_code] > head_slack) ? back[head_code] - head_slack : 0,
                            head_high: back[head_code],
                            data_low: (back[data_code] > data_slack) ? back[data_code] - data_slack : 0,
                            data_high: back[data_code]});
    end
    if (!short) return;

    owed_failures++;
    if (owed_failures > OwedShown) return;
    for (int k = 0; k < NumCreditCodes; k++)
      if (back[k] < least[k] && link_count[k] < OwedMost)
        mon_error($sformatf({"flit %0d at cycle %0d: credit link message carries %0d on code %0d (codes 0 to 11: %s, ",
                             "header %0d on code %0d). %0d messages of code %0d were delivered by cycle %0d, and ",
                             "the earlier flits with this flit's header and link messages return %0d, %0d short"},
                            flits, flit_start, link_count[k], k, counts, hdr.credit_count, hdr.credit_class, least[k],
                            k, cutoff, back[k], least[k] - back[k]));
  endfunction

  // HEADER RETURNS
  // A header returns the counter owed most, up to 255, as it stood when the return was formed. A return is
  // formed only after the previous one was taken, so this one was formed after the previous new payload flit
  // took its header, which is within the pipeline allowance before that flit's launch. A waiting return also
  // makes a payload flit ready at the next choice, so it was formed within the make time before this flit's launch.
  // Messages delivered by the later of the two cycles were owed then. Taking off the returns of the earlier
  // headers, and of the link messages up to two flits on (one made ahead of the return can open the flit after
  // next), leaves a lower bound of each counter.
  //
  // The make-time bound needs a sender that may choose a new payload flit at every choice. A flit is judged
  // only after a new payload flit of the same session with no resent flit since, and the check is switched on
  // only on clean lanes with a wire short enough that the replay window never fills.
  localparam int unsigned HeaderAfter = 2;         // later flits whose link messages are taken off
  localparam int unsigned HeaderShown = 8;         // failures reported in full

  typedef struct {
    longint unsigned at;
    int unsigned flit;
    int unsigned code;
    int unsigned count;
    int unsigned counted;                          // value of header_counted after this flit
    longint unsigned cutoff;
    int unsigned delivered[NumCreditCodes];        // messages delivered by the cutoff
    int unsigned headers[NumCreditCodes];          // returns in the headers of the earlier flits
  } header_wait_t;

  bit header_check;
  bit header_prev_valid;                           // a new payload flit went before, no resent one since
  int unsigned header_prev_session;                // value of sessions at that flit
  longint unsigned header_prev_at;                 // its first word
  int unsigned header_counted;                     // payload flits counted since the last cold link-up
  int unsigned header_back[NumCreditCodes];        // returns in headers
  int unsigned link_back[NumCreditCodes];          // returns in credit link messages
  header_wait_t header_wait[$];
  int unsigned header_checked;
  int unsigned header_bounded;                     // checks with a bound above zero
  int unsigned header_tight;                       // checks whose header count equals the bound
  int unsigned header_largest;                     // largest bound
  int unsigned header_failures;

  initial begin
    header_check = 0;
    header_checked = 0;
    header_bounded = 0;
    header_tight = 0;
    header_largest = 0;
    header_failures = 0;
    header_restart();
  end

  function automatic void header_restart();
    header_prev_valid = 0;
    header_prev_session = 0;
    header_prev_at = 0;
    header_counted = 0;
    for (int k = 0; k < NumCreditCodes; k++) begin
      header_back[k] = 0;
      link_back[k] = 0;
    end
    header_wait.delete();
  endfunction

  // called for every payload flit counted, fresh for a new one
  function automatic void header_note(input flit_hdr_t hdr, input int unsigned link_count[NumCreditCodes],
                                      input bit fresh);
    header_wait_t entry;
    longint unsigned make_cutoff;
    longint unsigned take_cutoff;

    // this flit, judged once two more are counted
    header_counted++;
    if (header_check && fresh && header_prev_valid && header_prev_session == sessions) begin
      make_cutoff = (flit_start > longint'(owed_lag())) ? flit_start - longint'(owed_lag()) : 0;
      take_cutoff = (header_prev_at > longint'(OwedPipe)) ? header_prev_at - longint'(OwedPipe) : 0;
      entry.at = flit_start;
      entry.flit = flits;
      entry.code = int'(hdr.credit_class);
      entry.count = int'(hdr.credit_count);
      entry.counted = header_counted;
      entry.cutoff = (make_cutoff > take_cutoff) ? make_cutoff : take_cutoff;
      for (int k = 0; k < NumCreditCodes; k++) begin
        entry.delivered[k] = (entry.cutoff == 0) ? 0 : delivered_log[owed_slot(entry.cutoff)][k];
        entry.headers[k] = header_back[k];
      end
      if (now - entry.cutoff < longint'(OwedHistory)) header_wait.push_back(entry);
    end
    if (fresh) begin
      header_prev_valid = 1;
      header_prev_session = sessions;
      header_prev_at = flit_start;
    end

    // returns of this flit
    if (hdr.credit_count != 0 && int'(hdr.credit_class) < NumCreditCodes)
      header_back[hdr.credit_class] += int'(hdr.credit_count);
    for (int k = 0; k < NumCreditCodes; k++) link_back[k] += link_count[k];

    while (header_wait.size() != 0 && header_wait[0].counted + HeaderAfter <= header_counted)
      header_judge(header_wait.pop_front());
  endfunction

  function automatic void header_judge(input header_wait_t entry);
    int least[NumCreditCodes];
    int bound;
    int most;
    string counts;
    bound = 0;
    most = 0;
    counts = "";
    for (int k = 0; k < NumCreditCodes; k++) begin
      least[k] = int'(entry.delivered[k]) - int'(entry.headers[k]) - int'(link_back[k]);
      if (least[k] < 0) least[k] = 0;
      if (least[k] > bound) begin
        bound = least[k];
        most = k;
      end
      counts = {counts, $sformatf("%s%0d", (k == 0) ? "" : ",", least[k])};
    end
    if (bound > int'(OwedMost)) bound = int'(OwedMost);
    header_checked++;
    if (bound > 0) header_bounded++;
    if (bound > 0 && int'(entry.count) == bound) header_tight++;
    if (bound > int'(header_largest)) header_largest = bound;
    if (int'(entry.count) >= bound) return;

    header_failures++;
    if (header_failures > HeaderShown) return;
    mon_error($sformatf({"flit %0d at cycle %0d: header returns %0d on code %0d, but code %0d owed at least %0d ",
                         "(%0d delivered by cycle %0d, %0d back in earlier headers, %0d in link messages up to ",
                         "two flits later; least owed on codes 0 to 11: %s)"}, entry.flit, entry.at, entry.count,
                        entry.code, most, bound, entry.delivered[most], entry.cutoff, entry.headers[most],
                        link_back[most], counts));
  endfunction

  function automatic void replay_payload(input flit_hdr_t hdr, input int unsigned msgs,
                                         input int unsigned head_slot[$]);
    int unsigned behind;
    if (!new_valid) begin
      new_valid = 1;
      new_seq = hdr.seq;
    end
    behind = seq_behind(hdr.seq);
    if (last_valid && hdr.seq != last_seq + 1'b1) begin
      restarts++;
      restart_log.push_back('{at: flit_start, seq: hdr.seq, back: behind != 0});
    end
    last_valid = 1;
    last_seq = hdr.seq;
    sent_at[hdr.seq] = flit_start;

    // pacing, so that the receiver extracts one message per cycle after a width increase
    if (pace_valid && flit_start - pace_start < longint'(pace_msgs))
      mon_error($sformatf("flit %0d: payload flit %0d cycles after one with %0d messages", flits,
                          flit_start - pace_start, pace_msgs));
    pace_valid = 1;
    pace_start = flit_start;
    pace_msgs = msgs;
    if (msgs > max_replay_msgs && behind != 0) max_replay_msgs = msgs;
    if (behind != 0 && msgs > msg_cap()) wide_replays++;
    if (behind != 0 && hdr.seq == '0 && last_wrap_seq == '1) replay_wraps++;
    last_wrap_seq = hdr.seq;

    last_new = behind == 0;
    unseen_ok = 0;
    if (behind == 0) begin
      new_flits++;
      new_seq = new_seq + 1'b1;
      sent_flit[hdr.seq] = flit;
      sent_known[hdr.seq] = 1;
      sent_cut[hdr.seq] = 0;
      count_flit(hdr, head_slot, 1);
    end else if (behind <= ReplayWindow) begin
      replayed_flits++;
      header_prev_valid = 0;
      if (sent_known[hdr.seq] && ((sent_flit[hdr.seq] ^ flit) & replay_mask) != '0)
        mon_error($sformatf("flit %0d: replay of payload sequence %0d differs from the original", flits, hdr.seq));
      if (sent_cut[hdr.seq]) begin
        sent_flit[hdr.seq] = flit;
        sent_known[hdr.seq] = 1;
        sent_cut[hdr.seq] = 0;
        count_flit(hdr, head_slot, 0);
      end
    end else begin
      mon_error($sformatf("flit %0d: payload sequence %0d, next new sequence %0d, replay window %0d", flits,
                          hdr.seq, new_seq, ReplayWindow));
    end
  endfunction

  // messages of one class in the whole new flits from first up to the next new sequence
  function automatic int unsigned unacked_msgs(input logic [SeqW-1:0] first, input int unsigned cls);
    logic [SeqW-1:0] seq;
    slot_map_t map;
    logic [7:0] head;
    int unsigned count;
    count = 0;
    if (seq_behind(first) > ReplayWindow) return 0;
    for (int i = 0; i < int'(seq_behind(first)); i++) begin
      seq = first + SeqW'(i);
      if (!sent_known[seq]) continue;
      map = slot_map_t'(sent_flit[seq][63:32]);
      for (int slot = 0; slot < NumSlots; slot++) begin
        head = sent_flit[seq][8*slot_byte(slot, 0)+:8];
        if (map.slot[slot] == SLOT_HEAD && int'(head[3:0]) == cls) count++;
      end
    end
    return count;
  endfunction

  // idle and control flits carry the next sequence to be sent, new or replayed
  function automatic void replay_pointer(input flit_hdr_t hdr);
    // The send path numbers a flit a few cycles before its first word, so a flit numbered just before a
    // link exit may never have reached the lanes.
    if (new_valid && unseen_ok && hdr.seq == new_seq + 1'b1) replay_cut(new_seq);
    if (new_valid && seq_behind(hdr.seq) > ReplayWindow)
      mon_error($sformatf("flit %0d: %s flit sequence %0d outside the replay window below %0d", flits,
                          hdr.kind == FLIT_IDLE ? "idle" : "control", hdr.seq, new_seq));
  endfunction

  // a flit numbered and then cut at a link exit is replayed later
  function automatic void replay_cut(input logic [SeqW-1:0] seq);
    if (!new_valid) begin
      new_valid = 1;
      new_seq = seq;
    end
    if (seq_behind(seq) != 0) return;
    new_seq = new_seq + 1'b1;
    sent_known[seq] = 0;
    sent_cut[seq] = 1;
    last_valid = 1;
    last_seq = seq;
  endfunction

  function automatic void nak_word(input logic [NumLanes-1:0][LaneW-1:0] word);
    ctrl_word_t cw;
    cw = ctrl_word_t'(word[phys[0]]);
    nak_log.push_back('{at: now, seq: cw.field});
  endfunction

  // acks and naks in the headers of good flits
  function automatic void replay_ack(input flit_hdr_t hdr);
    if (hdr.ack_kind == ACK_NAK) begin
      if (!prev_nak || hdr.ack_seq != prev_nak_seq) begin
        nak_headers++;
        nak_header_log.push_back('{at: flit_start, seq: hdr.ack_seq});
      end
      prev_nak = 1;
      prev_nak_seq = hdr.ack_seq;
    end else begin
      prev_nak = 0;
    end
    if (hdr.ack_kind != ACK_NONE) begin
      ack_seen = 1;
      ack_seq_last = hdr.ack_seq;
      ack_at_last = flit_start;
    end
  endfunction

  // LINK-UP RESTART
  // At a warm link-up the sender takes the peer's expected sequence x from the link-up message as an ack and
  // restarts from it, so x is the next payload flit to send. Every idle and control flit with the up flag
  // names x until the first payload flit, which is x. A die sends payload flits only after it commits, and by
  // then both dies have sent their link-up messages, so whether the link-up was cold is judged at that flit or
  // when the session ends without one.
  function automatic void linkup_start();
    linkup_judge();
    up_cold_mark = tb_cold_linkups;
    up_seen = 0;
    up_open = 0;
  endfunction

  function automatic void linkup_flit(input flit_hdr_t hdr, input bit up);
    string kind;
    if (!up) return;
    if (!up_seen) begin
      up_seen = 1;
      up_open = 1;
      up_at = flit_start;
      up_log.push_back(flit_start);
      up_known = tb_linkup_held[Dir];
      up_expected = tb_linkup_expected[Dir];
      up_next_new = new_seq;
      // x is held for resend when it lies in the replay window below the next new sequence, since the peer
      // never names one below the oldest unacked flit
      up_held = new_valid ? seq_behind(up_expected) <= ReplayWindow : up_expected == '0;
      up_wrong = 0;
      up_wrong_text = "";
      up_payload = 0;
    end
    if (!up_open) return;
    if (hdr.kind == FLIT_PAYLOAD) begin
      up_payload = 1;
      up_payload_seq = hdr.seq;
      up_payload_flit = flits;
      linkup_judge();
    end else if (hdr.seq != up_expected) begin
      kind = (hdr.kind == FLIT_IDLE) ? "idle" : "control";
      if (up_wrong == 0)
        up_wrong_text = $sformatf("flit %0d, %0d cycles after the first flit with the up flag, is %s with sequence %0d",
                                  flits, flit_start - up_at, kind, hdr.seq);
      up_wrong++;
    end
  endfunction

  function automatic void linkup_judge();
    if (!up_open) return;
    up_open = 0;
    if (tb_cold_linkups != up_cold_mark || !up_known || !up_held) return;
    warm_linkups++;
    if (up_expected != up_next_new) warm_restarts++;
    if (up_wrong != 0)
      mon_error($sformatf({"warm link-up on the peer's expected sequence %0d (next new %0d): %0d idle or control ",
                           "flits with the up flag name another sequence, the first is %s"}, up_expected,
                          up_next_new, up_wrong, up_wrong_text));
    if (up_payload && up_payload_seq != up_expected)
      mon_error($sformatf({"warm link-up on the peer's expected sequence %0d (next new %0d): first payload flit %0d ",
                           "has sequence %0d"}, up_expected, up_next_new, up_payload_flit, up_payload_seq));
  endfunction

  // A nak needs a payload flit lost on the way to this die after its last link-up. lost_at holds the first
  // word times of the payload flits corrupted towards it.
  function automatic bit nak_provoked(input longint unsigned at, input longint unsigned lost_at[$]);
    longint unsigned since;
    bit after_up;
    since = 0;
    after_up = 0;
    foreach (up_log[k])
      if (up_log[k] <= at) begin
        since = up_log[k];
        after_up = 1;
      end
    if (!after_up) return 1;
    foreach (lost_at[j]) if (lost_at[j] > since && lost_at[j] < at) return 1;
    return 0;
  endfunction

  function automatic int unsigned naks_unprovoked(input longint unsigned lost_at[$], output string first);
    int unsigned count;
    count = 0;
    first = "";
    foreach (nak_log[i])
      if (!nak_provoked(nak_log[i].at, lost_at)) begin
        if (count == 0) first = $sformatf("nak word for %0d in cycle %0d", nak_log[i].seq, nak_log[i].at);
        count++;
      end
    foreach (nak_header_log[i])
      if (!nak_provoked(nak_header_log[i].at, lost_at)) begin
        if (count == 0)
          first = $sformatf("nak header for %0d in a flit from cycle %0d", nak_header_log[i].seq, nak_header_log[i].at);
        count++;
      end
    return count;
  endfunction

  // PING TAGS
  // A die's pings carry consecutive tags. The only ping that can go unseen is the one handed over when the
  // die leaves flit mode, which may be cut on the lanes or never launched, so every exit since the last ping
  // seen allows the tag one more step. A reset of the die leaves the next tag open.
  //
  // An echo answers the newest ping its die has received, and each ping once. Pings can be lost on the way,
  // so an echo carries the tag of a ping the other die sent whole before it and after the ping of this die's
  // previous echo, and the oldest such match is taken.
  localparam int unsigned PingShown = 8;          // failures reported in full
  localparam int unsigned PingListed = 6;         // pings named in an echo failure

  bit ping_valid;                                 // a ping was seen since the die's last reset
  logic [7:0] ping_tag;
  longint unsigned ping_at;
  int unsigned ping_exits;                        // exits from flit mode since that ping
  int unsigned pings;                             // seen whole
  int unsigned ping_judged;                       // judged against the ping before
  int unsigned ping_skips;                        // of them a step of more than one, across an exit
  int unsigned ping_failures;
  int unsigned echoes;                            // seen whole and judged
  int unsigned echo_older;                        // of them the answer to a ping before the last one sent
  int unsigned echo_failures;
  int unsigned echo_next;                         // oldest ping of the other die a new echo may answer

  initial begin
    ping_valid = 0;
    ping_tag = '0;
    ping_at = 0;
    ping_exits = 0;
    pings = 0;
    ping_judged = 0;
    ping_skips = 0;
    ping_failures = 0;
    echoes = 0;
    echo_older = 0;
    echo_failures = 0;
    echo_next = 0;
    tb_pings[Dir].delete();
  end

  function automatic void ping_note(input logic [7:0] tag);
    int unsigned step;
    string range;
    pings++;
    tb_pings[Dir].push_back('{start: flit_start, done: now, tag: tag});
    if (ping_valid) begin
      ping_judged++;
      step = int'(8'(tag - ping_tag));
      if (step > 1) ping_skips++;
      if (step == 0 || step > 1 + ping_exits) begin
        ping_failures++;
        range = "";
        if (ping_exits != 0) range = $sformatf(" to %0d", 8'(ping_tag + 8'(1 + ping_exits)));
        if (ping_failures <= PingShown)
          mon_error($sformatf({"flit %0d at cycle %0d: ping tag %0d after tag %0d at cycle %0d with %0d exits from ",
                               "flit mode between, expected %0d%s"}, flits, flit_start, tag, ping_tag, ping_at,
                              ping_exits, 8'(ping_tag + 1'b1), range));
      end
    end
    ping_valid = 1;
    ping_tag = tag;
    ping_at = flit_start;
    ping_exits = 0;
  endfunction

  function automatic void echo_note(input logic [7:0] tag);
    int found;
    int sent;
    string listed;
    echoes++;
    found = -1;
    sent = int'(echo_next) - 1;
    for (int i = int'(echo_next); i < tb_pings[1-Dir].size(); i++) begin
      if (tb_pings[1-Dir][i].done >= flit_start) break;
      sent = i;
      if (found < 0 && tb_pings[1-Dir][i].tag == tag) found = i;
    end
    if (found >= 0) begin
      if (found < sent) echo_older++;
      echo_next = found + 1;
      return;
    end

    echo_failures++;
    if (echo_failures > PingShown) return;
    listed = "";
    for (int i = (sent + 1 > int'(PingListed)) ? sent + 1 - int'(PingListed) : 0; i <= sent; i++) begin
      if (listed != "") listed = {listed, ", "};
      listed = {listed, $sformatf("%0d at %0d", tb_pings[1-Dir][i].tag, tb_pings[1-Dir][i].start)};
    end
    if (listed == "") listed = "none";
    mon_error($sformatf({"flit %0d at cycle %0d: echo tag %0d answers no ping sent whole by the other die before ",
                         "it and after the ping of the previous echo (%0d such pings; last pings sent: %s)"}, flits,
                        flit_start, tag, sent + 1 - int'(echo_next), listed));
  endfunction

  function automatic string ping_figures();
    return $sformatf("pings=%0d judged=%0d skips=%0d echoes=%0d older=%0d", pings, ping_judged, ping_skips, echoes,
                     echo_older);
  endfunction


  // FLIT CHECKS
  function automatic void check_flit();
    logic [31:0] crc0;
    logic [31:0] crc1;
    flit_hdr_t hdr;
    slot_map_t map;
    int unsigned msgs;
    int unsigned cap;
    int unsigned slot;
    logic [7:0] head;
    logic [2:0] len;
    logic [3:0] cls;
    logic [7:0] op;
    int unsigned head_slot[$];

    flits++;
    crc0 = ag_tb_crc32(flit, Crc0Byte - 124, 124);
    crc1 = ag_tb_crc32(flit, Half1Byte, 124);
    // A die that leaves flit mode may cut its last flit short, so a bad flit is an error only when the
    // lanes go on carrying flits after it.
    if (crc0 !== flit[8*Crc0Byte+:32] || crc1 !== flit[8*Crc1Byte+:32]) begin
      crc_bad++;
      bad_pending = 1;
      bad_text = $sformatf({"flit %0d CRC0 %08h (zlib %08h) CRC1 %08h (zlib %08h), header %08h, slot map %08h, ",
                            "bytes 240-255 %032h, followed by more flits"}, flits, flit[8*Crc0Byte+:32], crc0,
                           flit[8*Crc1Byte+:32], crc1, flit[31:0], flit[63:32], flit[FlitW-1-:128]);
      bad_seq_valid = crc0 === flit[8*Crc0Byte+:32] && flit[19:18] == FLIT_PAYLOAD;
      bad_seq = flit[7:0];
      return;
    end
    crc_good++;

    hdr = flit_hdr_t'(flit[31:0]);
    replay_linkup();
    replay_ack(hdr);
    start_log.push_back('{at: flit_start, seq: hdr.seq});
    start_kind.push_back(int'(hdr.kind));
    if (start_log.size() > 256) begin
      void'(start_log.pop_front());
      void'(start_kind.pop_front());
    end
    map = slot_map_t'(flit[63:32]);
    linkup_flit(hdr, map.up);
    kinds[hdr.kind]++;
    if (hdr.kind == 2'd3) mon_error($sformatf("flit %0d has kind 3", flits));
    if (hdr.ack_kind == 2'd3) mon_error($sformatf("flit %0d has ack kind 3", flits));
    if (map.rsvd !== 1'b0) mon_error($sformatf("flit %0d slot map bit 31 set", flits));
    if (map.up) up_flits++;

    // slot walk
    msgs = 0;
    slot = 0;
    while (slot < NumSlots) begin
      case (map.slot[slot])
        SLOT_HEAD: begin
          head = flit_byte(slot_byte(slot, 0));
          cls = head[3:0];
          len = head[6:4];
          if (head[7] || !length_ok(cls, len) || slot + int'(len) > NumSlots) begin
            mon_error($sformatf("flit %0d slot %0d: bad message head %02h", flits, slot, head));
            return;
          end
          for (int s = 1; s < len; s++)
            if (map.slot[slot+s] != SLOT_BODY)
              mon_error($sformatf("flit %0d slot %0d: body slot missing for head in slot %0d", flits,
                                  slot + s, slot));
          head_slot.push_back(slot);
          msgs_class[cls]++;
          msgs++;
          if (cls == CLS_STREAM && flit_byte(slot_byte(slot, 1))[7:2] != 6'd0)
            mon_error($sformatf("flit %0d slot %0d: stream message bits 15:10 not zero", flits, slot));
          slot = slot + int'(len);
        end
        SLOT_EMPTY: begin
          for (int j = 0; j < SlotBytes; j++)
            if (flit_byte(slot_byte(slot, j)) != 8'h00) begin
              mon_error($sformatf("flit %0d empty slot %0d not zero", flits, slot));
              break;
            end
          slot++;
        end
        default: begin
          mon_error($sformatf("flit %0d slot %0d: code %0d outside a message", flits, slot,
                              map.slot[slot]));
          return;
        end
      endcase
    end

    // kinds
    case (hdr.kind)
      FLIT_PAYLOAD: begin
        payload_flits++;
        if (msgs == 0 && hdr.credit_count == 0)
          mon_error($sformatf("flit %0d: payload flit without message or credit", flits));
        foreach (head_slot[i]) begin
          head = flit_byte(slot_byte(head_slot[i], 0));
          op = flit_byte(slot_byte(head_slot[i], 1));
          if (head[3:0] == CLS_LINK && op != LINK_CREDIT)
            mon_error($sformatf("flit %0d: link operation %0d in a payload flit", flits, op));
        end
        replay_payload(hdr, msgs, head_slot);
        if (last_new)
          foreach (head_slot[i]) begin
            head = flit_byte(slot_byte(head_slot[i], 0));
            if (head[3:0] == CLS_STREAM && flit_byte(slot_byte(head_slot[i], 1))[StreamDetBit-8]) begin
              flagged_at.push_back(flit_start);
              flagged_due.push_back({flit_byte(slot_byte(head_slot[i], 7)), flit_byte(slot_byte(head_slot[i], 6)),
                                     flit_byte(slot_byte(head_slot[i], 5)), flit_byte(slot_byte(head_slot[i], 4))});
            end
          end
        if (first_seq < 0) first_seq = int'(hdr.seq);
        // a resent flit does not move the highest sequence sent
        if (!seq_valid || SeqW'(next_seq - hdr.seq) == '0 || SeqW'(next_seq - hdr.seq) > SeqW'(ReplayWindow))
          next_seq = hdr.seq + 1'b1;
        seq_valid = 1;
        msgs_per_flit[msgs]++;
        if (msgs > max_msgs) max_msgs = msgs;
        // cap of a new flit, higher for the images kept across the exit
        if (last_new) begin
          cap = msg_cap();
          if (packed_left != 0) begin
            if (packed_cap > cap) cap = packed_cap;
            packed_left--;
          end
          if (msgs > cap) mon_error($sformatf("flit %0d: %0d messages at x%0d, cap %0d", flits, msgs, width, cap));
        end
        if (msgs == msg_cap()) begin
          full_flits++;
          full_run++;
          if (full_run > max_full_run) max_full_run = full_run;
        end else begin
          full_run = 0;
        end
      end
      FLIT_IDLE: begin
        full_run = 0;
        if (msgs != 0) mon_error($sformatf("flit %0d: idle flit with %0d messages", flits, msgs));
        replay_pointer(hdr);
      end
      FLIT_CONTROL: begin
        full_run = 0;
        head = flit_byte(slot_byte(0, 0));
        op = flit_byte(slot_byte(0, 1));
        if (msgs != 1 || map.slot[0] != SLOT_HEAD || head[3:0] != CLS_LINK || op == LINK_CREDIT || op > 8'(LINK_READY))
          mon_error($sformatf("flit %0d: control flit with %0d messages, head %02h, operation %0d", flits,
                              msgs, head, op));
        if (op == LINK_PING) ping_note(flit_byte(slot_byte(0, 2)));
        if (op == LINK_ECHO) echo_note(flit_byte(slot_byte(0, 2)));
        replay_pointer(hdr);
      end
      default: ;
    endcase
  endfunction

  // LANE DECODE
  function automatic bit is_pattern(input int unsigned lane, input logic [LaneW-1:0] word);
    ctrl_word_t cw;
    cw = ctrl_word_t'(word);
    return cw.code == CodePattern && cw.field == 8'(lane) && cw.check == ~8'(lane);
  endfunction

  function automatic void leave_flit_mode();
    if (mode == MON_FLIT) exit_cut = flit_words != 0 || bad_pending;
    if (mode == MON_FLIT) ping_exits++;
    if (mode == MON_FLIT && flit_words != 0) cut_flits++;
    if (bad_pending) begin
      cut_flits++;
      if (bad_seq_valid) begin
        replay_cut(bad_seq);
        seq_valid = 1;
        next_seq = bad_seq + 1'b1;
      end
    end
    // the header of a flit cut after its first word is known, and a numbered flit is resent later
    if (mode == MON_FLIT && flit_words != 0 && flit[19:18] == FLIT_PAYLOAD) replay_cut(flit[7:0]);
    if (mode == MON_FLIT && flit_words != 0) begin
      cut_header = flit[31:0];
      cut_words = flit_words;
    end
    bad_pending = 0;
    flit_words = 0;
    full_run = 0;
  endfunction

  function automatic void more_flits();
    if (bad_pending) mon_error(bad_text);
    bad_pending = 0;
  endfunction

  function automatic void marker_cycle(input logic [NumLanes-1:0][LaneW-1:0] word,
                                       input logic [NumLanes-1:0] has_marker);
    ctrl_word_t cw;
    int unsigned rank;
    logic [7:0] check;
    bit flit_mode;
    bit first;

    first = 1;
    rank = 0;
    check = '0;
    for (int p = 0; p < NumLanes; p++) begin
      cw = ctrl_word_t'(word[p]);
      if (has_marker[p]) begin
        if (cw.field != 8'(rank)) mon_error($sformatf("marker on lane %0d names logical lane %0d, expected %0d",
                                                     p, cw.field, rank));
        if (!first && cw.check != check) mon_error($sformatf("marker check bytes differ on lane %0d", p));
        if (rank < MaxActive) phys[rank] = p;
        check = cw.check;
        first = 0;
        rank++;
      end else if (word[p] != '0) begin
        mon_error($sformatf("lane %0d not zero in a marker cycle (%08h)", p, word[p]));
      end
    end
    if (rank != 4 && rank != 8 && rank != 16) mon_error($sformatf("marker on %0d lanes", rank));
    flit_mode = check[7];

    // the count starts at 0 on entry to align
    if (mode != MON_FLIT && mode != MON_ALIGN && (check[6:0] != 7'd0 || flit_mode))
      mon_error($sformatf("first marker after training has count %0d and flit mode %0b", check[6:0], flit_mode));
    if ((mode == MON_FLIT || mode == MON_ALIGN) && has_marker != active)
      mon_error($sformatf("active lanes changed from %05h to %05h without retraining", active, has_marker));
    if ((mode == MON_FLIT || mode == MON_ALIGN) && marker_valid && check[6:0] != marker_count + 1'b1)
      mon_error($sformatf("marker count %0d after %0d", check[6:0], marker_count));
    if (mode == MON_ALIGN && !flit_mode && marker_valid && since_marker != 16)
      mon_error($sformatf("align markers %0d cycles apart", since_marker));
    if (mode == MON_FLIT && flit_words != 0)
      mon_error($sformatf("marker after word %0d of a flit", flit_words));

    if (mode == MON_FLIT && flit_mode) more_flits();
    else if (mode == MON_FLIT) leave_flit_mode();
    if (flit_mode && mode != MON_FLIT) begin
      linkup_start();
      replay_session();
      sessions++;
      session_width = rank;
      session_lanes = has_marker;
      prev_next_seq = seq_valid ? int'(next_seq) : -1;
      prev_exit_cut = exit_cut;
      first_seq = -1;
      seq_valid = 0;
      session_nak = 0;
      flit_words = 0;
    end
    mode = flit_mode ? MON_FLIT : MON_ALIGN;
    active = has_marker;
    width = rank;
    marker_valid = 1;
    marker_count = check[6:0];
    since_marker = 0;
    markers++;
    if (flit_mode) flit_markers++;
    for (int l = 0; l < MaxActive; l++) scr[l] = scr_seed(l);
  endfunction

  always @(posedge clk_i) begin
    logic [NumLanes-1:0][LaneW-1:0] word;
    logic [NumLanes-1:0] has_marker;
    logic [NumLanes-1:0] has_pattern;
    int unsigned marker_lanes;
    int unsigned nak_lanes;
    int unsigned active_markers;
    int unsigned beat;
    int unsigned cycle;
    int unsigned cycles_per_beat;
    logic [LaneW-1:0] data;
    logic [LaneW-1:0] expect_key;
    ctrl_word_t cw;

    word = lane_i;
    now++;
    owed_deliver(delivered_i);
    since_marker++;
    off_flit = (mode == MON_FLIT) ? 0 : off_flit + 1;

    if (!rst_ni || word == '0) begin
      leave_flit_mode();
      if (!rst_ni) ping_valid = 0;
      mode = MON_OFF;
      marker_valid = 0;
      for (int p = 0; p < NumLanes; p++) pattern_pos[p] = 0;
    end else begin
      has_marker = '0;
      has_pattern = '0;
      marker_lanes = 0;
      nak_lanes = 0;
      active_markers = 0;
      for (int p = 0; p < NumLanes; p++) begin
        cw = ctrl_word_t'(word[p]);
        if (cw.code == CodeMarker) begin
          has_marker[p] = 1'b1;
          marker_lanes++;
          if (active[p]) active_markers++;
        end
        if (cw.code == CodeNak && active[p]) nak_lanes++;
        has_pattern[p] = is_pattern(p, word[p]);
      end

      if ((mode == MON_FLIT || mode == MON_ALIGN) ? (2 * active_markers > width || marker_lanes >= 4)
                                                  : marker_lanes >= 4) begin
        marker_cycle(word, has_marker);
        for (int p = 0; p < NumLanes; p++) pattern_pos[p] = 0;
      end else if (mode == MON_FLIT && 2 * nak_lanes > width) begin
        more_flits();
        naks++;
        nak_word(word);
        session_nak = 1;
        for (int p = 0; p < NumLanes; p++) begin
          cw = ctrl_word_t'(word[p]);
          if (active[p] && (cw.code != CodeNak || cw.check != ~cw.field))
            mon_error($sformatf("nak word %08h on lane %0d", word[p], p));
          if (!active[p] && word[p] != '0) mon_error($sformatf("unused lane %0d not zero in a nak cycle", p));
        end
      end else if (has_pattern != '0 || mode == MON_PATTERN) begin
        // pattern blocks per lane; errors count only inside complete blocks
        leave_flit_mode();
        mode = MON_PATTERN;
        marker_valid = 0;
        for (int p = 0; p < NumLanes; p++) begin
          if (has_pattern[p]) begin
            if (pattern_pos[p] == PatternBlockWords) begin
              pattern_blocks++;
              pattern_errors += pattern_pending[p];
              if (pattern_pending[p] != 0)
                mon_error($sformatf("pattern block on lane %0d with %0d wrong words", p, pattern_pending[p]));
            end
            pattern_pos[p] = 1;
            pattern_scr[p] = scr_seed(p);
            pattern_pending[p] = 0;
          end else if (pattern_pos[p] != 0 && pattern_pos[p] < PatternBlockWords) begin
            expect_key = scr_key(pattern_scr[p]);
            if (word[p] != expect_key) pattern_pending[p]++;
            pattern_pos[p]++;
          end else begin
            pattern_pos[p] = 0;
          end
        end
      end else if (mode == MON_FLIT || mode == MON_ALIGN) begin
        for (int p = 0; p < NumLanes; p++)
          if (!active[p] && word[p] != '0) mon_error($sformatf("unused lane %0d sends %08h", p, word[p]));
        cycles_per_beat = 16 / width;
        beat = flit_words / cycles_per_beat;
        cycle = flit_words % cycles_per_beat;
        for (int l = 0; l < width; l++) begin
          data = word[phys[l]] ^ scr_key(scr[l]);
          if (mode == MON_ALIGN) begin
            if (data != '0) mon_error($sformatf("align word on lane %0d descrambles to %08h", phys[l], data));
          end else begin
            flit[8*(64*beat+4*(cycle*width+l))+:32] = data;
          end
        end
        if (mode == MON_ALIGN) begin
          align_words++;
        end else begin
          more_flits();
          if (flit_words == 0) flit_start = now;
          flit_words++;
          if (flit_words == 4 * cycles_per_beat) begin
            check_flit();
            flit_words = 0;
          end
        end
      end
    end
  end

endmodule
