// Receive path from beats to messages: good flits against flits with a good CRC and a bad format.
// The bench models read the design's outputs at the falling edge, while the design resets asynchronously.
// verilator lint_off SYNCASYNCNET
module ag_flitrecv_tb;
  import ag_pkg::*;

  import "DPI-C" function int unsigned ag_tb_crc32(
    input bit [FlitW-1:0] flit,
    input int first,
    input int count
  );

  localparam int unsigned NumBufs = 3;
  localparam int unsigned BufIdxW = 2;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned FlitGap = 12;  // idle cycles after each flit, so extraction never falls behind
  localparam int unsigned LinkClass = 15;
  localparam int unsigned BeatGaps[3] = '{0, 1, 3};  // idle cycles between beats at x16, x8 and x4

  // RECEIVE PATH
  logic                             clk_i;
  logic                             rst_ni;
  logic      [        StampW-1:0]   time_i;
  logic      [          SeqW-1:0]   expected_seq;
  logic      [         BeatW-1:0]   rx_beat;
  logic                             rx_beat_valid;
  logic                             rx_beat_sof;
  logic                             rx_flit_arrive;
  logic                             cold_start;
  logic      [       NumBufs-1:0]   buf_free;
  logic                             wr_valid;
  logic      [       BufIdxW-1:0]   wr_buf;
  logic      [               1:0]   wr_beat;
  logic      [       NumBufs-1:0]   claim;
  logic      [       NumBufs-1:0]   release_buf;
  logic                             drain_valid;
  logic      [       BufIdxW-1:0]   drain_buf;
  logic      [      NumSlots-1:0]   drain_heads;
  logic      [NumSlots-1:0][2:0]    drain_len;
  logic                             ctrl_rx_valid;
  ctrl_msg_t                        ctrl_rx;
  logic      [        StampW-1:0]   ctrl_rx_stamp;
  logic                             credit_valid;
  logic      [        ClassW-1:0]   credit_class;
  logic      [       CreditW-1:0]   credit_count;
  logic                             crc_err;
  logic                             up_flag;
  logic                             hdr_valid;
  flit_hdr_t                        hdr;
  logic                             msg_valid;
  logic                             link_valid;
  msg_t                             msg;

  ag_flit_recv #(
      .NumBufs(NumBufs),
      .BufIdxW(BufIdxW)
  ) u_recv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .flit_en_i        (1'b1),
      .up_flag_i        (1'b1),
      .cold_start_i     (cold_start),
      .expected_seq_i   (expected_seq),
      .rx_beat_i        (rx_beat),
      .rx_beat_valid_i  (rx_beat_valid),
      .rx_beat_sof_i    (rx_beat_sof),
      .rx_flit_arrive_i (rx_flit_arrive),
      .rx_flit_mode_i   (1'b1),
      .buf_free_i       (buf_free),
      .wr_valid_o       (wr_valid),
      .wr_buf_o         (wr_buf),
      .wr_beat_o        (wr_beat),
      .claim_o          (claim),
      .release_o        (release_buf),
      .drain_valid_o    (drain_valid),
      .drain_buf_o      (drain_buf),
      .drain_heads_o    (drain_heads),
      .drain_len_o      (drain_len),
      .ctrl_rx_valid_o  (ctrl_rx_valid),
      .ctrl_rx_o        (ctrl_rx),
      .ctrl_rx_stamp_o  (ctrl_rx_stamp),
      .rx_credit_valid_o(credit_valid),
      .rx_credit_class_o(credit_class),
      .rx_credit_count_o(credit_count),
      .rx_crc_err_o     (crc_err),
      .rx_up_flag_o     (up_flag),
      .rx_hdr_valid_o   (hdr_valid),
      .rx_hdr_o         (hdr)
  );

  ag_flit_extract #(
      .NumBufs(NumBufs),
      .BufIdxW(BufIdxW)
  ) u_extract (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cold_start_i (cold_start),
      .wr_valid_i   (wr_valid),
      .wr_buf_i     (wr_buf),
      .wr_beat_i    (wr_beat),
      .wr_data_i    (rx_beat),
      .claim_i      (claim),
      .release_i    (release_buf),
      .drain_valid_i(drain_valid),
      .drain_buf_i  (drain_buf),
      .drain_heads_i(drain_heads),
      .drain_len_i  (drain_len),
      .buf_free_o   (buf_free),
      .msg_valid_o  (msg_valid),
      .link_valid_o (link_valid),
      .msg_o        (msg)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // RANDOM SOURCE
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // ERRORS
  longint unsigned cycle;
  int unsigned     errors;
  string           test_name;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MaxErrors) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // FLIT BUILDING
  // Lengths a class uses, from the class table of the specification.
  function automatic bit length_legal(input int unsigned cls, input int unsigned len);
    case (cls)
      0, 2, 4: return len == 1;
      1, 3, 5: return len == 5;
      6, 7, 8: return len == 1 || len == 5;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned legal_length(input int unsigned cls);
    if (cls inside {1, 3, 5}) return 5;
    if (cls inside {6, 7, 8}) return chance(50) ? 5 : 1;
    return 1;
  endfunction

  function automatic logic [SlotW-1:0] random_slot();
    logic [SlotW-1:0] slot;
    for (int i = 0; i < SlotW / 32; i++) slot[32*i+:32] = rand32();
    return slot;
  endfunction

  function automatic void put_byte(inout logic [FlitW-1:0] flit, input int unsigned index,
                                   input logic [7:0] value);
    flit[8*index+:8] = value;
  endfunction

  function automatic void put_slot(inout logic [FlitW-1:0] flit, input int unsigned slot,
                                   input logic [SlotW-1:0] value);
    for (int j = 0; j < SlotBytes; j++) put_byte(flit, slot_byte(slot, j), value[8*j+:8]);
  endfunction

  function automatic void seal(inout logic [FlitW-1:0] flit);
    int unsigned crc0;
    int unsigned crc1;
    crc0 = ag_tb_crc32(flit, 0, 124);
    crc1 = ag_tb_crc32(flit, 128, 124);
    flit[8*124+:32] = crc0;
    flit[8*252+:32] = crc1;
  endfunction

  function automatic logic [FlitW-1:0] header(input flit_kind_e kind, input logic [SeqW-1:0] seq);
    logic      [FlitW-1:0] flit;
    flit_hdr_t             head;
    flit       = '0;
    head       = '0;
    head.seq   = seq;
    head.kind  = kind;
    flit[31:0] = head;
    flit[8*SlotMapByte+30] = 1'b1;  // up flag
    return flit;
  endfunction

  function automatic void map_run(inout logic [FlitW-1:0] flit, input int unsigned head,
                                  input int unsigned len);
    flit[8*SlotMapByte+2*head+:2] = SLOT_HEAD;
    for (int k = 1; k < len; k++) flit[8*SlotMapByte+2*(head+k)+:2] = SLOT_BODY;
  endfunction

  // EXPECTATIONS
  msg_t        expect_msgs[$];
  bit          expect_link[$];
  ctrl_msg_t   expect_ctrls[$];
  int unsigned expect_errors;
  int unsigned seen_errors;
  int unsigned expect_up;  // good flits, each with the up flag
  int unsigned expect_hdr;  // good flits taken
  int unsigned seen_up;
  int unsigned seen_hdr;
  int unsigned good_flits;
  int unsigned bad_flits;
  int unsigned messages_seen;

  // One payload flit of one to four messages. With bad set, one message gets a length its class never uses,
  // or a link message gets a length or operation the link layer does not carry in payload flits.
  function automatic logic [FlitW-1:0] payload_flit(input logic [SeqW-1:0] seq, input bit bad,
                                                    ref msg_t msgs[$], ref bit links[$], output bit bad_placed);
    logic [FlitW-1:0] flit;
    int unsigned      count;
    int unsigned      slot;
    int unsigned      bad_index;
    flit      = header(FLIT_PAYLOAD, seq);
    count     = 1 + rand32() % 4;
    bad_index = rand32() % count;
    slot      = 0;
    bad_placed = 0;
    msgs.delete();
    links.delete();
    for (int m = 0; m < count; m++) begin
      int unsigned cls;
      int unsigned len;
      msg_t        message;
      logic [7:0]  op;
      cls = (rand32() % 10);
      if (cls == 9) cls = LinkClass;
      len = (cls == LinkClass) ? 1 : legal_length(cls);
      op  = 8'(LINK_CREDIT);
      if (bad && m == bad_index) begin
        if (cls == LinkClass) begin
          if (chance(50)) len = 2 + rand32() % 4;
          else op = 8'(1 + rand32() % 255);
        end else begin
          do len = 1 + rand32() % 5; while (length_legal(cls, len));
        end
      end
      if (slot + len > NumSlots) break;
      if (bad && m == bad_index) bad_placed = 1;
      message = '0;
      for (int k = 0; k < len; k++) message[SlotW*k+:SlotW] = random_slot();
      message[7:0] = {1'b0, 3'(len), 4'(cls)};
      if (cls == LinkClass) message[15:8] = op;
      for (int k = 0; k < len; k++) put_slot(flit, slot + k, message[SlotW*k+:SlotW]);
      map_run(flit, slot, len);
      msgs.push_back(message);
      links.push_back(cls == LinkClass);
      slot += len;
      if (slot < NumSlots && chance(20)) slot++;
    end
    seal(flit);
    return flit;
  endfunction

  // A control flit. With bad set, slot 0 holds another class, a length other than one, or an operation that
  // is not ping, echo, sync or sync acknowledge.
  function automatic logic [FlitW-1:0] control_flit(input logic [SeqW-1:0] seq, input bit bad,
                                                    output ctrl_msg_t message);
    logic [FlitW-1:0] flit;
    logic [SlotW-1:0] slot;
    int unsigned      cls;
    int unsigned      len;
    int unsigned      op;
    flit = header(FLIT_CONTROL, seq);
    cls  = LinkClass;
    len  = 1;
    op   = 1 + rand32() % 6;
    if (bad) begin
      case (rand32() % 3)
        0: do cls = rand32() % 16; while (cls == LinkClass);
        1: len = 2 + rand32() % 6;
        default: do op = rand32() % 256; while (op inside {[1 : 6]});
      endcase
    end
    slot = random_slot();
    slot[7:0] = {1'b0, 3'(len), 4'(cls)};
    slot[15:8] = 8'(op);
    put_slot(flit, 0, slot);
    map_run(flit, 0, 1);
    seal(flit);
    message = ctrl_msg_t'(slot);
    return flit;
  endfunction

  // DRIVE
  task automatic tick(input int unsigned cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  task automatic send(input logic [FlitW-1:0] flit);
    for (int b = 0; b < 4; b++) begin
      rx_beat        = flit[BeatW*b+:BeatW];
      rx_beat_valid  = 1'b1;
      rx_beat_sof    = (b == 0);
      rx_flit_arrive = (b == 0);
      tick(1);
    end
    rx_beat_valid  = 1'b0;
    rx_beat_sof    = 1'b0;
    rx_flit_arrive = 1'b0;
    tick(FlitGap);
  endtask

  // A payload flit is accepted only at the expected sequence, which the bench keeps like the replay receiver.
  task automatic send_payload(input bit bad);
    msg_t             msgs[$];
    bit               links[$];
    logic [FlitW-1:0] flit;
    bit               bad_placed;
    do flit = payload_flit(expected_seq, bad, msgs, links, bad_placed); while (bad && !bad_placed);
    if (bad) begin
      expect_errors++;
      bad_flits++;
    end else begin
      foreach (msgs[i]) begin
        expect_msgs.push_back(msgs[i]);
        expect_link.push_back(links[i]);
      end
      expect_up++;
      expect_hdr++;
      good_flits++;
    end
    send(flit);
  endtask

  task automatic send_control(input bit bad);
    ctrl_msg_t        message;
    logic [FlitW-1:0] flit;
    flit = control_flit(expected_seq, bad, message);
    if (bad) begin
      expect_errors++;
      bad_flits++;
    end else begin
      expect_ctrls.push_back(message);
      expect_up++;
      expect_hdr++;
      good_flits++;
    end
    send(flit);
  endtask

  // COLD START
  // A cold link-up flushes the receive buffer but exempts no flit from the CRC count. A flit is caught when
  // the cold start falls between its first beat and the cycle after its last beat, which is its verdict, and
  // a caught flit may give nothing but its error.
  typedef enum int unsigned {
    FLAW_NONE,
    FLAW_FORMAT,
    FLAW_BIT
  } flaw_e;

  typedef struct {
    logic [FlitW-1:0] flit;
    bit               caught;
    int               first;  // cycle of beat 0, from the first beat sent
    int               last;
    string            text;
  } cold_flit_t;

  // A flit of either kind with the given flaw. A flipped bit always breaks one of the two CRCs. Unless the
  // flit will be caught by the cold start, what it must produce is queued like any other flit.
  function automatic logic [FlitW-1:0] cold_case_flit(input bit control, input flaw_e flaw,
                                                      input logic [SeqW-1:0] seq, input bit caught,
                                                      output string text);
    logic      [FlitW-1:0] flit;
    msg_t                  msgs  [$];
    bit                    links [$];
    bit                    bad_placed;
    ctrl_msg_t             message;
    if (control) begin
      flit = control_flit(seq, flaw == FLAW_FORMAT, message);
    end else begin
      do flit = payload_flit(seq, flaw == FLAW_FORMAT, msgs, links, bad_placed);
      while ((flaw == FLAW_FORMAT) && !bad_placed);
    end
    if (flaw == FLAW_BIT) flit[rand32()%FlitW] ^= 1'b1;
    case (flaw)
      FLAW_NONE: text = "good";
      FLAW_FORMAT: text = "bad-format";
      default: text = "corrupted";
    endcase
    text = {text, control ? " control flit" : " payload flit"};
    if (flaw != FLAW_NONE) begin
      expect_errors++;
      bad_flits++;
    end else if (!caught) begin
      if (control) begin
        expect_ctrls.push_back(message);
      end else begin
        foreach (msgs[i]) begin
          expect_msgs.push_back(msgs[i]);
          expect_link.push_back(links[i]);
        end
      end
      expect_up++;
      expect_hdr++;
      good_flits++;
    end
    return flit;
  endfunction

  function automatic string width_name(input int unsigned gap);
    case (gap)
      0: return "x16";
      1: return "x8";
      default: return "x4";
    endcase
  endfunction

  // Sends the flits one beat every gap + 1 cycles, the next flit one beat time after the last, and pulses
  // the cold start at cycle cold_at counted from the first beat. The expected sequence restarts at the cold
  // start. No buffer may be written or claimed in the cold start cycle or for a caught flit after it.
  task automatic send_cold(ref cold_flit_t flits[$], input int unsigned gap, input int cold_at);
    int beat_count;
    int length;
    beat_count = 4 * flits.size();
    length = (beat_count - 1) * (gap + 1) + 1;
    if (cold_at >= length) length = cold_at + 1;
    for (int c = (cold_at < 0) ? cold_at : 0; c < length; c++) begin
      int  beat;
      bit  on_beat;
      bit  caught_beat;
      beat        = (c < 0) ? 0 : c / (gap + 1);
      on_beat     = (c >= 0) && (c % (gap + 1) == 0) && (beat < beat_count);
      caught_beat = on_beat && flits[beat/4].caught && (c >= cold_at);
      rx_beat_valid  = on_beat;
      rx_beat_sof    = on_beat && (beat % 4 == 0);
      rx_flit_arrive = on_beat && (beat % 4 == 0);
      rx_beat        = on_beat ? flits[beat/4].flit[BeatW*(beat%4)+:BeatW] : '0;
      cold_start     = (c == cold_at);
      if (c == cold_at) expected_seq = '0;
      #1;
      if ((c == cold_at) && (wr_valid || (claim != '0))) begin
        fail($sformatf("buffer %s in the cold start cycle", wr_valid ? "written" : "claimed"));
      end
      if (caught_beat && (c != cold_at) && (wr_valid || (claim != '0))) begin
        fail($sformatf("beat %0d of a caught %s %s a buffer", beat % 4, flits[beat/4].text,
                       wr_valid ? "writes" : "claims"));
      end
      tick(1);
    end
    rx_beat_valid  = 1'b0;
    rx_beat_sof    = 1'b0;
    rx_flit_arrive = 1'b0;
    cold_start     = 1'b0;
    tick(FlitGap);
  endtask

  // Compares what came out so far with what the flits sent must give, then takes the outputs as the new
  // baseline so that one fault is reported once.
  task automatic check_outputs(input string what);
    if (seen_errors != expect_errors) begin
      fail($sformatf("%s: %0d CRC errors counted, %0d expected", what, seen_errors, expect_errors));
    end
    if (seen_up != expect_up) begin
      fail($sformatf("%s: %0d up flags seen, %0d expected", what, seen_up, expect_up));
    end
    if (seen_hdr != expect_hdr) begin
      fail($sformatf("%s: %0d headers taken, %0d expected", what, seen_hdr, expect_hdr));
    end
    if (expect_msgs.size() != 0) fail($sformatf("%s: %0d messages missing", what, expect_msgs.size()));
    if (expect_ctrls.size() != 0) begin
      fail($sformatf("%s: %0d control messages missing", what, expect_ctrls.size()));
    end
    expect_errors = seen_errors;
    expect_up = seen_up;
    expect_hdr = seen_hdr;
    expect_msgs.delete();
    expect_link.delete();
    expect_ctrls.delete();
  endtask

  // One flit at a given beat spacing, or two back to back at x16, with the cold start anywhere from the
  // cycle before the first beat to the verdict of the first flit. Any flit that starts after the cold
  // start is a normal one and is sent with the restarted sequence. A normal flit of either kind follows.
  task automatic cold_case(input int unsigned gap, input bit pair, input int cold_at, input bit control,
                           input flaw_e flaw);
    cold_flit_t           flits[$];
    string                what;
    int                   count;
    logic      [SeqW-1:0] seq;
    bit                   restarted;
    count     = pair ? 2 : 1;
    seq       = expected_seq;
    restarted = 0;
    for (int f = 0; f < count; f++) begin
      cold_flit_t entry;
      flaw_e      entry_flaw;
      bit         entry_control;
      entry.first   = 4 * f * (gap + 1);
      entry.last    = entry.first + 3 * (gap + 1);
      entry.caught  = (cold_at >= entry.first) && (cold_at <= entry.last + 1);
      entry_control = (f == 0) ? control : chance(30);
      entry_flaw    = (f == 0) ? flaw : flaw_e'(rand32() % 3);
      if ((cold_at <= entry.first) && !restarted) begin
        seq       = '0;
        restarted = 1;
      end
      entry.flit = cold_case_flit(entry_control, entry_flaw, seq, entry.caught, entry.text);
      if (!entry.caught && !entry_control && (entry_flaw == FLAW_NONE)) seq++;
      flits.push_back(entry);
    end
    what = $sformatf("cold start %0d cycles after beat 0 of a %s at %s", cold_at, flits[0].text,
                     width_name(gap));
    if (pair) what = {what, $sformatf(", then a %s", flits[1].text)};
    send_cold(flits, gap, cold_at);
    check_outputs(what);
    if (chance(30)) send_control(chance(30));
    else send_payload(chance(30));
    check_outputs({"flit after a ", what});
  endtask

  // CHECKS
  always @(negedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      time_i <= time_i + 1;
      if (crc_err) seen_errors++;
      if (up_flag) seen_up++;
      if (hdr_valid) seen_hdr++;
      if (hdr_valid && hdr.kind == FLIT_PAYLOAD && hdr.seq == expected_seq) begin
        expected_seq = expected_seq + 1'b1;
      end
      if (msg_valid || link_valid) begin
        messages_seen++;
        if (expect_msgs.size() == 0) begin
          fail($sformatf("message of class %0d with none expected", msg[3:0]));
        end else begin
          msg_t want;
          bit   want_link;
          want      = expect_msgs.pop_front();
          want_link = expect_link.pop_front();
          if (msg != want) fail($sformatf("message of class %0d differs from the one sent (class %0d)",
                                          msg[3:0], want[3:0]));
          if (link_valid != want_link) fail("message on the wrong output");
        end
      end
      if (ctrl_rx_valid) begin
        if (expect_ctrls.size() == 0) fail($sformatf("control message op %0d with none expected", ctrl_rx.op));
        else if (ctrl_rx != expect_ctrls.pop_front()) fail("control message differs from the one sent");
      end
      if (credit_valid) fail("credit return from a flit without one");
    end
  end

  // TESTS
  task automatic run(input int unsigned flits, input int unsigned bad_percent,
                     input int unsigned control_percent);
    for (int f = 0; f < flits; f++) begin
      bit bad;
      bad = chance(bad_percent);
      if (chance(control_percent)) send_control(bad);
      else send_payload(bad);
    end
  endtask

  // Every position of the cold start against one flit at x16, x8 and x4 beat spacing and against two flits
  // back to back, for each flaw, with a normal flit before every case.
  task automatic run_cold(input int unsigned rounds);
    for (int r = 0; r < rounds; r++) begin
      foreach (BeatGaps[g]) begin
        for (int cold_at = -1; cold_at <= 3 * int'(BeatGaps[g] + 1) + 1; cold_at++) begin
          for (int kind = 0; kind < 6; kind++) begin
            run(1, 30, 30);
            cold_case(BeatGaps[g], 0, cold_at, (kind % 2) != 0, flaw_e'(kind / 2));
          end
        end
      end
      for (int cold_at = -1; cold_at <= 4; cold_at++) begin
        for (int kind = 0; kind < 6; kind++) begin
          run(1, 30, 30);
          cold_case(0, 1, cold_at, (kind % 2) != 0, flaw_e'(kind / 2));
        end
      end
    end
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    cycle = 0;
    expect_errors = 0;
    seen_errors = 0;
    expect_up = 0;
    expect_hdr = 0;
    seen_up = 0;
    seen_hdr = 0;
    good_flits = 0;
    bad_flits = 0;
    messages_seen = 0;
    time_i = '0;
    expected_seq = '0;
    rx_beat = '0;
    rx_beat_valid = 1'b0;
    rx_beat_sof = 1'b0;
    rx_flit_arrive = 1'b0;
    cold_start = 1'b0;
    rst_ni = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "good";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    tick(3);
    rst_ni = 1'b1;
    tick(3);
    case (test_name)
      "good":        run(400, 0, 25);
      "bad_length":  run(400, 50, 0);
      "bad_control": run(400, 50, 100);
      "mixed":       run(1000, 30, 30);
      "cold_start":  run_cold(3);
      default:       fail($sformatf("no test named %s", test_name));
    endcase
    tick(30);
    if (expect_msgs.size() != 0) fail($sformatf("%0d messages never delivered", expect_msgs.size()));
    if (expect_ctrls.size() != 0) fail($sformatf("%0d control messages never delivered", expect_ctrls.size()));
    if (seen_errors != expect_errors) fail($sformatf("%0d CRC errors counted, %0d flits with a bad format",
                                                     seen_errors, expect_errors));
    if (seen_up != expect_up) fail($sformatf("%0d up flags seen, %0d good flits", seen_up, expect_up));
    if (seen_hdr != expect_hdr) fail($sformatf("%0d headers taken, %0d good flits", seen_hdr, expect_hdr));
    if (errors == 0) begin
      $display("PASS flitrecv_%s seed=%0d cycles=%0d good=%0d bad=%0d messages=%0d", test_name, seed, cycle,
               good_flits, bad_flits, messages_seen);
    end else begin
      $display("FAIL flitrecv_%s seed=%0d cycles=%0d errors=%0d", test_name, seed, cycle, errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL flitrecv_%s errors=%0d watchdog", test_name, errors);
    $finish;
  end

endmodule
