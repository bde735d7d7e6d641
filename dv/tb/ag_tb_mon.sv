module ag_tb_mon
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic [NumLanes-1:0][LaneW-1:0] lane_i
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
  localparam int unsigned ReplayWindow = 32;   // unacked payload flits
  bit top_valid;                               // highest payload sequence seen, kept across sessions
  logic [SeqW-1:0] top_seq;
  bit resent;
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
    top_valid = 0;
    top_seq = '0;
    resent = 0;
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

  function automatic int unsigned msg_cap();
    return (width == 16) ? 4 : ((width == 8) ? 8 : 15);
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

  // FLIT CHECKS
  function automatic void check_flit();
    logic [31:0] crc0;
    logic [31:0] crc1;
    flit_hdr_t hdr;
    slot_map_t map;
    int unsigned msgs;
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
    map = slot_map_t'(flit[63:32]);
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
        if (seq_valid && !seq_fits(hdr.seq))
          mon_error($sformatf("flit %0d: payload sequence %0d, expected %0d", flits, hdr.seq, next_seq));
        if (first_seq < 0) first_seq = int'(hdr.seq);
        // A resent flit may hold up to the cap of the width it was packed at, also across a retrain.
        resent = top_valid && (SeqW'(top_seq - hdr.seq) != '0) && (SeqW'(top_seq - hdr.seq) <= SeqW'(ReplayWindow));
        if (!resent) begin
          top_seq = hdr.seq + 1'b1;
          top_valid = 1;
        end
        // a resent flit does not move the highest sequence sent
        if (!seq_valid || SeqW'(next_seq - hdr.seq) == '0 || SeqW'(next_seq - hdr.seq) > SeqW'(ReplayWindow))
          next_seq = hdr.seq + 1'b1;
        seq_valid = 1;
        msgs_per_flit[msgs]++;
        if (msgs > max_msgs) max_msgs = msgs;
        if (msgs > (resent ? 15 : msg_cap()))
          mon_error($sformatf("flit %0d: %0d messages at x%0d, cap %0d", flits, msgs, width, msg_cap()));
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
        if (seq_valid && !seq_fits(hdr.seq))
          mon_error($sformatf("flit %0d: idle flit sequence %0d, next payload %0d", flits, hdr.seq, next_seq));
      end
      FLIT_CONTROL: begin
        full_run = 0;
        head = flit_byte(slot_byte(0, 0));
        op = flit_byte(slot_byte(0, 1));
        if (msgs != 1 || map.slot[0] != SLOT_HEAD || head[3:0] != CLS_LINK || op == LINK_CREDIT || op > 8'd4)
          mon_error($sformatf("flit %0d: control flit with %0d messages, head %02h, operation %0d", flits,
                              msgs, head, op));
        if (seq_valid && !seq_fits(hdr.seq))
          mon_error($sformatf("flit %0d: control flit sequence %0d, next payload %0d", flits, hdr.seq,
                              next_seq));
      end
      default: ;
    endcase
  endfunction

  // A replay sends sequences up to the window behind the highest one sent, and a flit lost on the wire after a
  // nak word moves it on.

  function automatic bit seq_fits(input logic [SeqW-1:0] seq);
    return (seq == next_seq) || (SeqW'(next_seq - seq) <= SeqW'(ReplayWindow)) || session_nak;
  endfunction

  // LANE DECODE
  function automatic bit is_pattern(input int unsigned lane, input logic [LaneW-1:0] word);
    ctrl_word_t cw;
    cw = ctrl_word_t'(word);
    return cw.code == CodePattern && cw.field == 8'(lane) && cw.check == ~8'(lane);
  endfunction

  function automatic void leave_flit_mode();
    if (mode == MON_FLIT) exit_cut = flit_words != 0 || bad_pending;
    if (mode == MON_FLIT && flit_words != 0) cut_flits++;
    if (bad_pending) begin
      cut_flits++;
      if (bad_seq_valid) begin
        seq_valid = 1;
        next_seq = bad_seq + 1'b1;
      end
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
    since_marker++;
    off_flit = (mode == MON_FLIT) ? 0 : off_flit + 1;

    if (!rst_ni || word == '0) begin
      leave_flit_mode();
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
