// The send path stand-in and the checker keep their state in blocking order inside clocked blocks.
// verilator lint_off BLKSEQ
// The stand-ins read the reset at the falling edge, while the design resets asynchronously.
// verilator lint_off SYNCASYNCNET
module ag_replay_tb;
  import ag_pkg::*;

  localparam int unsigned Window = 32;
  localparam int unsigned NakToStaged = 7;     // nak word in, resent flit staged, no store running
  localparam int unsigned MaxErrors = 10;

  // PORTS
  logic             clk_i;
  logic             rst_ni;
  logic             up_flag_i;
  logic             link_up_i;
  logic             cold_start_i;
  logic [SeqW-1:0]  peer_expected_seq_i;
  logic [15:0]      rtt_i;
  logic [15:0]      replay_timeout_i;
  logic [7:0]       replay_limit_i;
  logic [15:0]      nak_timer_i;
  logic [SeqW-1:0]  tx_next_seq_o;
  logic [SeqW-1:0]  tx_idle_seq_o;
  logic             tx_up_o;
  logic             tx_new_ok_o;
  logic             tx_new_take_i;
  logic [1:0]       tx_new_stream_i;
  logic [3:0]       tx_new_coh_i;
  logic             store_valid_i;
  logic [1:0]       store_beat_i;
  logic [BeatW-1:0] store_data_i;
  logic             replay_valid_o;
  logic [FlitW-1:0] replay_flit_o;
  logic             replay_take_i;
  ack_kind_e        ack_kind_o;
  logic [SeqW-1:0]  ack_seq_o;
  logic [SeqW-1:0]  rx_expected_seq_o;
  logic             rx_hdr_valid_i;
  flit_hdr_t        rx_hdr_i;
  logic             rx_nak_valid_i;
  logic [SeqW-1:0]  rx_nak_seq_i;
  logic             tx_nak_req_o;
  logic             tx_nak_cancel_o;
  logic [SeqW-1:0]  tx_nak_seq_o;
  logic             tx_nak_sent_i;
  logic             retrain_o;
  logic             cnt_nak_o;
  logic             cnt_replay_o;
  logic             cnt_timeout_o;
  logic [1:0]       drop_stream_o;
  logic [3:0]       drop_coh_o;

  ag_replay dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .up_flag_i          (up_flag_i),
    .link_up_i          (link_up_i),
    .cold_start_i       (cold_start_i),
    .peer_expected_seq_i(peer_expected_seq_i),
    .rtt_i              (rtt_i),
    .replay_timeout_i   (replay_timeout_i),
    .replay_limit_i     (replay_limit_i),
    .nak_timer_i        (nak_timer_i),
    .tx_next_seq_o      (tx_next_seq_o),
    .tx_idle_seq_o      (tx_idle_seq_o),
    .tx_up_o            (tx_up_o),
    .tx_new_ok_o        (tx_new_ok_o),
    .tx_new_take_i      (tx_new_take_i),
    .tx_new_stream_i    (tx_new_stream_i),
    .tx_new_coh_i       (tx_new_coh_i),
    .store_valid_i      (store_valid_i),
    .store_beat_i       (store_beat_i),
    .store_data_i       (store_data_i),
    .replay_valid_o     (replay_valid_o),
    .replay_flit_o      (replay_flit_o),
    .replay_take_i      (replay_take_i),
    .ack_kind_o         (ack_kind_o),
    .ack_seq_o          (ack_seq_o),
    .rx_expected_seq_o  (rx_expected_seq_o),
    .rx_hdr_valid_i     (rx_hdr_valid_i),
    .rx_ack_valid_i     (rx_hdr_valid_i),
    .rx_hdr_i           (rx_hdr_i),
    .rx_nak_valid_i     (rx_nak_valid_i),
    .rx_nak_seq_i       (rx_nak_seq_i),
    .tx_nak_req_o       (tx_nak_req_o),
    .tx_nak_cancel_o    (tx_nak_cancel_o),
    .tx_nak_seq_o       (tx_nak_seq_o),
    .tx_nak_sent_i      (tx_nak_sent_i),
    .retrain_o          (retrain_o),
    .cnt_nak_o          (cnt_nak_o),
    .cnt_replay_o       (cnt_replay_o),
    .cnt_timeout_o      (cnt_timeout_o),
    .drop_stream_o      (drop_stream_o),
    .drop_coh_o         (drop_coh_o)
  );

  // Inputs change at the falling edge and outputs are read there. Tasks drive one time unit later, after the
  // stand-in has counted the cycle.
  initial clk_i = 1'b0;
  always #10 clk_i = ~clk_i;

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
  int unsigned errors;
  string test_name;
  string figures;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MaxErrors) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // SEND PATH STAND-IN
  // A flit is chosen every period cycles: a staged resent flit first, else a new flit when allowed, and
  // either only while the link is up and tx_up_o is set. A new flit is stored beat by beat in the four
  // cycles after its take.
  int unsigned period;
  bit send_en;
  bit new_en;
  int unsigned choice_wait;
  int unsigned store_left;
  logic [SeqW-1:0] store_seq;

  logic [FlitW-1:0] image[256];
  bit image_valid[256];
  int unsigned image_stream[256];
  int unsigned image_coh[256];
  logic [FlitW-1:0] compare_mask;

  logic [SeqW-1:0] model_next;                 // N as the takes count it
  logic [SeqW-1:0] model_oldest;               // O after every ack sent so far
  logic [SeqW-1:0] oldest_hist[8];             // O in the last cycles, as the design may still see it
  int unsigned new_takes;
  int unsigned replay_takes;
  longint unsigned replay_take_at[$];
  logic [SeqW-1:0] replay_take_seq[$];
  longint unsigned new_take_at[$];
  logic [SeqW-1:0] new_take_seq[$];
  longint unsigned staged_at[$];
  bit staged_q;

  // pulses seen
  int unsigned replays_seen;
  int unsigned timeouts_seen;
  int unsigned retrains_seen;
  int unsigned naks_counted;
  longint unsigned timeout_at[$];
  longint unsigned replay_pulse_at[$];

  // a sequence from O to N - 1 (or to N with include_next) in any of the last eight cycles
  function automatic bit recently_unacked(input logic [SeqW-1:0] seq, input bit include_next);
    for (int i = 0; i < 8; i++)
      if (SeqW'(seq - oldest_hist[i]) < SeqW'(model_next - oldest_hist[i]) ||
          (include_next && seq == model_next))
        return 1;
    return 0;
  endfunction

  function automatic logic [FlitW-1:0] new_image(input logic [SeqW-1:0] seq);
    logic [FlitW-1:0] flit;
    flit_hdr_t hdr;
    for (int i = 0; i < FlitW / 32; i++) flit[32*i+:32] = rand32();
    hdr = flit_hdr_t'(flit[31:0]);
    hdr.seq = seq;
    hdr.kind = FLIT_PAYLOAD;
    hdr.credit_class = 4'(rand32() % NumClasses);
    flit[31:0] = hdr;
    return flit;
  endfunction

  always @(negedge clk_i) begin
    logic [SeqW-1:0] seq;
    bit payload_ok;
    cycle++;
    for (int i = 7; i > 0; i--) oldest_hist[i] = oldest_hist[i-1];
    oldest_hist[0] = model_oldest;
    tx_new_take_i = 1'b0;
    tx_new_stream_i = '0;
    tx_new_coh_i = '0;
    replay_take_i = 1'b0;
    store_valid_i = 1'b0;
    store_beat_i = '0;

    // pulses
    if (rst_ni) begin
      if (cnt_replay_o) begin
        replays_seen++;
        replay_pulse_at.push_back(cycle);
      end
      if (cnt_timeout_o) begin
        timeouts_seen++;
        timeout_at.push_back(cycle);
      end
      if (retrain_o) retrains_seen++;
      if (cnt_nak_o) naks_counted++;
      if (replay_valid_o && !staged_q) staged_at.push_back(cycle);
      staged_q = replay_valid_o;
      if (send_en && !recently_unacked(tx_idle_seq_o, 1))
        fail($sformatf("idle sequence %0d outside oldest %0d to next %0d", tx_idle_seq_o, model_oldest, model_next));
    end

    // stores of the last new flit
    if (store_left != 0) begin
      store_valid_i = 1'b1;
      store_beat_i = 2'(4 - store_left);
      store_data_i = image[store_seq][BeatW*(4-store_left)+:BeatW];
      store_left--;
    end

    // flit choice
    if (rst_ni && send_en) begin
      if (choice_wait != 0) begin
        choice_wait--;
      end else begin
        choice_wait = period - 1;
        payload_ok = link_up_i && tx_up_o;
        if (payload_ok && replay_valid_o) begin
          replay_take_i = 1'b1;
          seq = replay_flit_o[SeqW-1:0];
          replay_takes++;
          replay_take_at.push_back(cycle);
          replay_take_seq.push_back(seq);
          if (!image_valid[seq])
            fail($sformatf("resent flit %0d was never stored", seq));
          else if (((replay_flit_o ^ image[seq]) & compare_mask) != '0)
            fail($sformatf("resent flit %0d differs from the stored one", seq));
          if (!recently_unacked(seq, 0))
            fail($sformatf("resent flit %0d is not unacked (oldest %0d, next %0d)", seq, model_oldest, model_next));
        end else if (payload_ok && tx_new_ok_o && new_en && store_left == 0) begin
          if (tx_next_seq_o != model_next)
            fail($sformatf("next sequence %0d, %0d new flits taken make it %0d", tx_next_seq_o, new_takes,
                           model_next));
          if (SeqW'(model_next - oldest_hist[1]) >= SeqW'(Window))
            fail($sformatf("new flit allowed with %0d unacked", SeqW'(model_next - oldest_hist[1])));
          seq = tx_next_seq_o;
          image[seq] = new_image(seq);
          image_valid[seq] = 1;
          image_stream[seq] = rand32() % 4;
          image_coh[seq] = rand32() % 16;
          tx_new_take_i = 1'b1;
          tx_new_stream_i = 2'(image_stream[seq]);
          tx_new_coh_i = 4'(image_coh[seq]);
          store_seq = seq;
          store_left = 4;
          model_next = seq + 1'b1;
          new_takes++;
          new_take_at.push_back(cycle);
          new_take_seq.push_back(seq);
        end
      end
    end
  end

  // STIMULUS HELPERS
  task automatic tick(input int unsigned count);
    repeat (count) @(negedge clk_i);
    #1;
  endtask

  // an ack or nak from the peer in the header of a good flit, which names the receiver's own E so it causes
  // no nak on the receive side
  task automatic peer_header(input ack_kind_e kind, input logic [SeqW-1:0] seq);
    flit_hdr_t hdr;
    @(negedge clk_i);
    #1;
    hdr = '0;
    hdr.kind = FLIT_IDLE;
    hdr.seq = rx_expected_seq_o;
    hdr.ack_kind = kind;
    hdr.ack_seq = seq;
    rx_hdr_i = hdr;
    rx_hdr_valid_i = 1'b1;
    ack_model(seq);
    @(negedge clk_i);
    #1;
    rx_hdr_valid_i = 1'b0;
  endtask

  task automatic nak_word(input logic [SeqW-1:0] seq);
    @(negedge clk_i);
    #1;
    rx_nak_seq_i = seq;
    rx_nak_valid_i = 1'b1;
    ack_model(seq);
    @(negedge clk_i);
    #1;
    rx_nak_valid_i = 1'b0;
  endtask

  function automatic void ack_model(input logic [SeqW-1:0] seq);
    if (SeqW'(seq - model_oldest) <= SeqW'(model_next - model_oldest)) model_oldest = seq;
  endfunction

  // a received flit for the receive side
  task automatic rx_flit(input flit_kind_e kind, input logic [SeqW-1:0] seq);
    flit_hdr_t hdr;
    @(negedge clk_i);
    #1;
    hdr = '0;
    hdr.kind = kind;
    hdr.seq = seq;
    hdr.ack_kind = ACK_ACK;
    hdr.ack_seq = model_oldest;
    rx_hdr_i = hdr;
    rx_hdr_valid_i = 1'b1;
    @(negedge clk_i);
    #1;
    rx_hdr_valid_i = 1'b0;
  endtask

  task automatic wait_takes(input int unsigned count, input int unsigned limit);
    int unsigned target;
    longint unsigned start;
    target = new_takes + count;
    start = cycle;
    while (new_takes < target && cycle - start < longint'(limit)) @(negedge clk_i);
    if (new_takes < target) fail($sformatf("only %0d of %0d new flits taken in %0d cycles", new_takes + count - target,
                                           count, limit));
  endtask

  task automatic wait_replay_of(input logic [SeqW-1:0] seq, input int unsigned limit);
    int unsigned seen;
    longint unsigned start;
    seen = replay_take_seq.size();
    start = cycle;
    while (cycle - start < longint'(limit)) begin
      @(negedge clk_i);
      for (int i = seen; i < replay_take_seq.size(); i++) if (replay_take_seq[i] == seq) return;
    end
    fail($sformatf("flit %0d not resent within %0d cycles", seq, limit));
  endtask

  // the next replay_valid_o rise after a cycle
  function automatic longint unsigned staged_after(input longint unsigned from);
    foreach (staged_at[i]) if (staged_at[i] > from) return staged_at[i];
    return 0;
  endfunction

  // resent sequences taken after a cycle, in order
  function automatic string resent_after(input longint unsigned from);
    string text;
    text = "";
    foreach (replay_take_at[i]) if (replay_take_at[i] > from) text = {text, $sformatf("%0d ", replay_take_seq[i])};
    return text;
  endfunction

  function automatic bit resent_in_order(input longint unsigned from, input logic [SeqW-1:0] first,
                                         input logic [SeqW-1:0] last);
    logic [SeqW-1:0] want;
    want = first;
    foreach (replay_take_at[i]) begin
      if (replay_take_at[i] <= from) continue;
      if (replay_take_seq[i] != want) return 0;
      if (want == last) return 1;
      want++;
    end
    return 0;
  endfunction

  task automatic reset_dut();
    rst_ni = 1'b0;
    send_en = 0;
    new_en = 0;
    tick(4);
    store_left = 0;
    choice_wait = 0;
    model_next = '0;
    model_oldest = '0;
    for (int i = 0; i < 256; i++) image_valid[i] = 0;
    @(negedge clk_i);
    rst_ni = 1'b1;
    tick(3);
  endtask

  task automatic link_up();
    up_flag_i = 1'b1;
    tick(2);
    link_up_i = 1'b1;
    tick(2);
  endtask

  // ack everything sent so far and wait for the window to empty
  task automatic ack_all();
    new_en = 0;
    tick(8);
    peer_header(ACK_ACK, model_next);
    tick(12);
  endtask

  // TESTS
  // restarts from a nak word and a header nak, a repeated nak inside and outside two round trips
  task automatic test_nak();
    longint unsigned sent;
    longint unsigned staged;
    int unsigned replays;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(10, 200);
    new_en = 0;
    tick(12);
    peer_header(ACK_ACK, model_oldest + 8'd3);

    // nak word with no store running
    tick(6);
    replays = replays_seen;
    sent = cycle + 1;
    nak_word(model_oldest + 8'd2);
    wait_replay_of(model_next - 8'd1, 200);
    staged = staged_after(sent);
    if (staged == 0 || staged - sent > longint'(NakToStaged))
      fail($sformatf("nak word in cycle %0d, resent flit staged in %0d, bound %0d cycles", sent, staged,
                     NakToStaged));
    if (!resent_in_order(sent, model_oldest, model_next - 8'd1))
      fail($sformatf("after a nak from %0d resent %s", model_oldest, resent_after(sent)));
    if (replays_seen != replays + 1) fail($sformatf("%0d replay pulses for one nak", replays_seen - replays));
    figures = $sformatf("nak_to_staged=%0d", staged - sent);

    // the same nak again inside two round trips only acknowledges
    replays = replays_seen;
    sent = cycle + 1;
    nak_word(model_oldest);
    tick(60);
    if (replays_seen != replays || resent_after(sent) != "")
      fail($sformatf("repeated nak within two round trips restarted: %0d pulses, resent %s", replays_seen - replays,
                     resent_after(sent)));

    // and restarts once two round trips have passed
    tick(2 * int'(rtt_i));
    replays = replays_seen;
    sent = cycle + 1;
    nak_word(model_oldest);
    wait_replay_of(model_next - 8'd1, 400);
    if (replays_seen != replays + 1 || !resent_in_order(sent, model_oldest, model_next - 8'd1))
      fail($sformatf("nak after two round trips: %0d pulses, resent %s", replays_seen - replays, resent_after(sent)));

    // header nak
    tick(2 * int'(rtt_i));
    replays = replays_seen;
    sent = cycle + 1;
    peer_header(ACK_NAK, model_oldest + 8'd1);
    wait_replay_of(model_next - 8'd1, 400);
    if (replays_seen != replays + 1 || !resent_in_order(sent, model_oldest, model_next - 8'd1))
      fail($sformatf("header nak: %0d pulses, resent %s", replays_seen - replays, resent_after(sent)));

    // a nak naming the next sequence acknowledges all and resends nothing
    tick(2 * int'(rtt_i));
    replays = replays_seen;
    sent = cycle + 1;
    nak_word(model_next);
    tick(60);
    if (replays_seen != replays || resent_after(sent) != "")
      fail($sformatf("nak of the next sequence: %0d pulses, resent %s", replays_seen - replays, resent_after(sent)));
    new_en = 1;
    wait_takes(4, 100);
    ack_all();
    figures = $sformatf("%s new=%0d resent=%0d replays=%0d", figures, new_takes, replay_takes, replays_seen);
  endtask

  // naks and acks 1 to 32 behind the oldest unacked flit are ignored
  task automatic test_stale();
    longint unsigned sent;
    logic [SeqW-1:0] oldest;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(30, 400);
    new_en = 0;
    tick(12);
    peer_header(ACK_ACK, model_next - 8'd4);
    tick(6);
    oldest = model_oldest;
    sent = cycle + 1;
    for (int k = 1; k <= 32; k += 5) begin
      nak_word(oldest - 8'(k));
      peer_header(ACK_NAK, oldest - 8'(k));
      peer_header(ACK_ACK, oldest - 8'(k));
    end
    model_oldest = oldest;
    tick(60);
    if (replays_seen != 0 || resent_after(sent) != "")
      fail($sformatf("stale naks restarted: %0d pulses, resent %s", replays_seen, resent_after(sent)));
    if (tx_idle_seq_o != model_next)
      fail($sformatf("idle sequence %0d after stale naks, next %0d", tx_idle_seq_o, model_next));

    // the oldest flit is still the one before the stale naks
    sent = cycle + 1;
    nak_word(oldest);
    tick(40);
    if (!resent_in_order(sent, oldest, model_next - 8'd1))
      fail($sformatf("nak from %0d after stale naks resent %s", oldest, resent_after(sent)));
    ack_all();
    figures = $sformatf("new=%0d resent=%0d", new_takes, replay_takes);
  endtask

  // timeout replays from the oldest flit, and the replay limit retrains
  task automatic test_timeout();
    longint unsigned up_at;
    longint unsigned first_take;
    longint unsigned fired;
    reset_dut();
    replay_timeout_i = 100;
    replay_limit_i = 2;
    link_up();
    up_at = cycle - 2;
    send_en = 1;
    new_en = 1;
    wait_takes(1, 20);
    first_take = cycle;
    wait_takes(5, 100);
    new_en = 0;
    while (timeouts_seen == 0 && cycle - first_take < 400) @(negedge clk_i);
    fired = (timeouts_seen != 0) ? timeout_at[0] : 0;
    if (fired == 0 || fired < up_at + 100 || fired > first_take + 100 + 8)
      fail($sformatf("first timeout in cycle %0d, link up in %0d, first flit taken in %0d, timeout 100", fired, up_at,
                     first_take));
    wait_replay_of(model_next - 8'd1, 200);
    if (!resent_in_order(fired, 8'd0, model_next - 8'd1))
      fail($sformatf("timeout resent %s", resent_after(fired)));

    // two more timeouts without progress exceed the limit of 2
    while (timeouts_seen < 3 && cycle - fired < 600) @(negedge clk_i);
    tick(4);
    if (timeouts_seen != 3 || retrains_seen != 1)
      fail($sformatf("%0d timeouts, %0d retrain pulses, limit 2 allows two replays", timeouts_seen, retrains_seen));
    if (replays_seen < timeouts_seen) fail($sformatf("%0d timeouts, %0d replays", timeouts_seen, replays_seen));

    // progress restarts the count and stops the timer
    ack_all();
    fired = cycle;
    tick(400);
    if (timeouts_seen != 3 || retrains_seen != 1)
      fail($sformatf("timeouts went on after every flit was acked (%0d, %0d retrains)", timeouts_seen, retrains_seen));
    figures = $sformatf("first timeout after %0d cycles timeouts=%0d retrains=%0d", timeout_at[0] - first_take,
                        timeouts_seen, retrains_seen);
  endtask

  // at most 32 unacked flits, then only idle until an ack
  task automatic test_window();
    int unsigned before_ack;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(Window, 400);
    tick(200);
    if (new_takes != Window) fail($sformatf("%0d new flits without an ack, window %0d", new_takes, Window));
    if (tx_new_ok_o) fail("tx_new_ok_o high with the window full");
    if (tx_idle_seq_o != model_next) fail($sformatf("idle sequence %0d, next %0d", tx_idle_seq_o, model_next));
    before_ack = new_takes;
    peer_header(ACK_ACK, model_oldest + 8'd5);
    tick(100);
    if (new_takes != before_ack + 5)
      fail($sformatf("%0d new flits after an ack of 5 with the window full", new_takes - before_ack));
    figures = $sformatf("new=%0d most unacked=%0d", new_takes, Window);
    ack_all();
  endtask

  // sequences run through 255 to 0 while a replay crosses the wrap
  task automatic test_wrap();
    longint unsigned sent;
    logic [SeqW-1:0] from;
    int unsigned crossings;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    crossings = 0;
    for (int round = 0; round < 24; round++) begin
      wait_takes(20, 400);
      new_en = 0;
      tick(10);
      from = model_oldest + 8'(rand32() % 10);
      sent = cycle + 1;
      nak_word(from);
      wait_replay_of(model_next - 8'd1, 400);
      if (!resent_in_order(sent, from, model_next - 8'd1))
        fail($sformatf("nak from %0d with next %0d resent %s", from, model_next, resent_after(sent)));
      if (SeqW'(model_next - 8'd1) < from) crossings++;
      tick(2 * int'(rtt_i));
      peer_header(ACK_ACK, model_next - 8'(rand32() % 4));
      new_en = 1;
    end
    ack_all();
    if (crossings == 0) fail("no replay ran across the sequence wrap");
    figures = $sformatf("new=%0d resent=%0d replays across the wrap=%0d", new_takes, replay_takes, crossings);
  endtask

  // receive side: accept, duplicate, gap, nak timer and cancel, ack fields
  task automatic test_receive();
    logic [SeqW-1:0] expected;
    reset_dut();
    nak_timer_i = 40;
    tick(2);
    if (ack_kind_o != ACK_NONE) fail($sformatf("ack kind %0d with the up flag clear", ack_kind_o));
    link_up();
    expected = '0;
    for (int i = 0; i < 300; i++) begin
      case (rand32() % 10)
        0, 1, 2, 3, 4: begin
          rx_flit(FLIT_PAYLOAD, expected);
          if (rx_expected_seq_o != expected + 1'b1)
            fail($sformatf("flit %0d accepted, expected sequence now %0d", expected, rx_expected_seq_o));
          expected++;
        end
        5: begin
          rx_flit(FLIT_PAYLOAD, expected - 8'(1 + rand32() % 32));
          if (rx_expected_seq_o != expected) fail("a duplicate moved the expected sequence");
        end
        6, 7: begin
          // a gap shown by a payload or idle flit ahead
          rx_flit(chance(50) ? FLIT_PAYLOAD : FLIT_IDLE, expected + 8'(1 + rand32() % 32));
          if (rx_expected_seq_o != expected) fail("a flit ahead moved the expected sequence");
          if (ack_kind_o != ACK_NAK || ack_seq_o != expected)
            fail($sformatf("gap at %0d: ack kind %0d sequence %0d", expected, ack_kind_o, ack_seq_o));
        end
        default: begin
          tick(30 + rand32() % 40);
        end
      endcase
      if (ack_kind_o == ACK_ACK && ack_seq_o != expected)
        fail($sformatf("ack sequence %0d, expected %0d", ack_seq_o, expected));
    end
    figures = $sformatf("expected=%0d", expected);
  endtask

  // nak word requests of the receive side, seen cycle by cycle
  int unsigned nak_reqs;
  int unsigned nak_cancels;
  longint unsigned nak_req_at[$];
  longint unsigned nak_cancel_at[$];
  logic [SeqW-1:0] nak_req_seq[$];

  // The lane keeps one pending request, which a withdrawal clears unless a request comes in the same cycle,
  // and sends the word three cycles after the request.
  bit nak_pending;
  bit trace;
  longint unsigned nak_due;
  int unsigned nak_words;

  always @(negedge clk_i) begin
    tx_nak_sent_i = 1'b0;
    if (!rst_ni) begin
      nak_pending = 0;
    end else begin
      if (tx_nak_req_o) begin
        nak_reqs++;
        nak_req_at.push_back(cycle);
        nak_req_seq.push_back(tx_nak_seq_o);
        nak_pending = 1;
        nak_due = cycle + 3;
      end else if (tx_nak_cancel_o) begin
        nak_pending = 0;
      end
      if (trace && (tx_nak_req_o || tx_nak_cancel_o || tx_nak_sent_i))
        $display("cycle %0d: nak req=%0b cancel=%0b seq=%0d expected=%0d ack=%0d/%0d", cycle, tx_nak_req_o,
                 tx_nak_cancel_o, tx_nak_seq_o, rx_expected_seq_o, ack_kind_o, ack_seq_o);
      if (tx_nak_cancel_o) begin
        nak_cancels++;
        nak_cancel_at.push_back(cycle);
      end
      if (nak_pending && cycle >= nak_due) begin
        tx_nak_sent_i = 1'b1;
        nak_pending = 0;
        nak_words++;
      end
    end
  end

  task automatic test_nak_timer();
    longint unsigned gap_at;
    int unsigned first;
    reset_dut();
    nak_timer_i = 50;
    link_up();
    rx_flit(FLIT_PAYLOAD, 8'd0);
    rx_flit(FLIT_PAYLOAD, 8'd1);
    first = nak_reqs;
    gap_at = cycle + 1;
    rx_flit(FLIT_PAYLOAD, 8'd3);
    tick(2);
    if (nak_reqs != first + 1 || nak_req_at[first] > gap_at + 2)
      fail($sformatf("gap seen in cycle %0d, %0d nak requests", gap_at, nak_reqs - first));
    else if (tx_nak_seq_o != 8'd2) fail($sformatf("nak word sequence %0d, expected 2", tx_nak_seq_o));
    if (ack_kind_o != ACK_NAK || ack_seq_o != 8'd2) fail("header fields not nak 2 while naking");

    // a further gap while naking asks for no new word, the timer does
    rx_flit(FLIT_PAYLOAD, 8'd4);
    tick(20);
    if (nak_reqs != first + 1) fail("a second gap while naking requested another nak word");
    tick(40);
    if (nak_reqs != first + 2) fail($sformatf("%0d nak requests 60 cycles after the first, timer 50", nak_reqs - first));
    else if (nak_req_at[first+1] - nak_req_at[first] < 50 || nak_req_at[first+1] - nak_req_at[first] > 52)
      fail($sformatf("nak timer request %0d cycles after the last one, timer 50",
                     nak_req_at[first+1] - nak_req_at[first]));

    // the expected flit ends naking, and no word is left to withdraw
    rx_flit(FLIT_PAYLOAD, 8'd2);
    tick(2);
    if (ack_kind_o != ACK_ACK || ack_seq_o != 8'd3) fail($sformatf("after the repair ack kind %0d sequence %0d",
                                                                   ack_kind_o, ack_seq_o));
    tick(120);
    if (nak_reqs != first + 2) fail("nak requests after naking ended");

    // a request still waiting in the lane is withdrawn when the expected flit comes first
    first = nak_words;
    rx_flit(FLIT_PAYLOAD, 8'd4);
    rx_flit(FLIT_PAYLOAD, 8'd3);
    tick(10);
    if (nak_words != first) fail("a nak word went out although the expected flit came before it");
    if (rx_expected_seq_o != 8'd4) fail($sformatf("expected sequence %0d after the repair, 4 wanted", rx_expected_seq_o));
    rx_flit(FLIT_PAYLOAD, 8'd4);
    rx_flit(FLIT_PAYLOAD, 8'd5);

    // the up flag clears naking and the ack kind
    rx_flit(FLIT_IDLE, 8'd8);
    tick(2);
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    tick(2);
    if (ack_kind_o != ACK_NONE) fail("ack kind not 0 with the up flag clear");
    peer_expected_seq_i = '0;
    link_up();
    if (ack_kind_o != ACK_ACK) fail($sformatf("ack kind %0d after a link-up, naking must stop", ack_kind_o));
    figures = $sformatf("nak requests=%0d withdrawals=%0d", nak_reqs, nak_cancels);
  endtask

  // Sequences outside the window in both directions: the receiver uses only the ack fields, and the sender
  // ignores acks and naks beyond its next sequence.
  task automatic test_outside();
    longint unsigned sent;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(10, 200);
    new_en = 0;
    tick(12);
    rx_flit(FLIT_PAYLOAD, 8'd0);
    sent = cycle + 1;
    // the first sequences past each end of the window
    rx_flit(FLIT_PAYLOAD, rx_expected_seq_o + 8'd33);
    rx_flit(FLIT_IDLE, rx_expected_seq_o + 8'd33);
    rx_flit(FLIT_PAYLOAD, rx_expected_seq_o - 8'd33);
    nak_word(model_next + 8'd1);
    nak_word(model_oldest - 8'd33);
    for (int i = 0; i < 20; i++) begin
      rx_flit(chance(50) ? FLIT_PAYLOAD : FLIT_IDLE, rx_expected_seq_o + 8'(40 + rand32() % 180));
      nak_word(model_next + 8'(1 + rand32() % 200));
      peer_header(chance(50) ? ACK_ACK : ACK_NAK, model_next + 8'(1 + rand32() % 200));
    end
    tick(40);
    if (rx_expected_seq_o != 8'd1) fail($sformatf("expected sequence %0d after flits outside the window", rx_expected_seq_o));
    if (nak_reqs != 0 || ack_kind_o != ACK_ACK) fail("flits outside the window started naking");
    if (replays_seen != 0 || resent_after(sent) != "") fail("acks or naks beyond the next sequence restarted");
    ack_all();
    figures = $sformatf("new=%0d", new_takes);
  endtask

  // cold start: counts of the unacked flits come out one flit per cycle, then everything is zero
  task automatic test_cold();
    int unsigned want_stream;
    int unsigned want_coh;
    int unsigned got_stream;
    int unsigned got_coh;
    longint unsigned pulse;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(12, 200);
    new_en = 0;
    tick(10);
    peer_header(ACK_ACK, model_oldest + 8'd5);
    rx_flit(FLIT_PAYLOAD, 8'd0);
    rx_flit(FLIT_PAYLOAD, 8'd1);
    tick(10);
    want_stream = 0;
    want_coh = 0;
    for (int s = 5; s < 12; s++) begin
      want_stream += image_stream[s];
      want_coh += image_coh[s];
    end
    send_en = 0;
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    tick(4);
    cold_start_i = 1'b1;
    pulse = cycle;
    tick(1);
    cold_start_i = 1'b0;
    got_stream = 0;
    got_coh = 0;
    repeat (40) begin
      got_stream += int'(drop_stream_o);
      got_coh += int'(drop_coh_o);
      if (cycle > pulse + 2 + 7 + 1 && (drop_stream_o != 0 || drop_coh_o != 0))
        fail("drop counts after the walk of seven flits");
      tick(1);
    end
    if (got_stream != want_stream || got_coh != want_coh)
      fail($sformatf("cold start dropped %0d stream and %0d coherence messages, unacked flits hold %0d and %0d",
                     got_stream, got_coh, want_stream, want_coh));
    if (tx_next_seq_o != 0 || tx_idle_seq_o != 0 || rx_expected_seq_o != 0)
      fail($sformatf("after the cold start next %0d idle %0d expected %0d", tx_next_seq_o, tx_idle_seq_o,
                     rx_expected_seq_o));
    model_next = '0;
    model_oldest = '0;
    for (int i = 0; i < 256; i++) image_valid[i] = 0;
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(4, 100);
    ack_all();
    if (replay_takes != 0) fail($sformatf("%0d flits resent around a cold start", replay_takes));
    figures = $sformatf("dropped stream=%0d coh=%0d", got_stream, got_coh);
  endtask

  // warm link-up: the peer's expected sequence acks and restarts, the buffer survives
  task automatic test_warm();
    longint unsigned sent;
    logic [SeqW-1:0] from;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(20, 300);
    new_en = 0;
    tick(10);
    peer_header(ACK_ACK, model_oldest + 8'd4);
    tick(5);
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    send_en = 0;
    tick(50);
    from = model_oldest + 8'd6;
    peer_expected_seq_i = from;
    ack_model(from);
    sent = cycle;
    send_en = 1;
    link_up();
    wait_replay_of(model_next - 8'd1, 400);
    if (!resent_in_order(sent, from, model_next - 8'd1))
      fail($sformatf("warm link-up with expected %0d resent %s", from, resent_after(sent)));
    if (replays_seen != 1) fail($sformatf("%0d replay pulses at the warm link-up", replays_seen));

    // a link-up whose expected sequence is the next one resends nothing
    tick(2 * int'(rtt_i));
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    tick(50);
    peer_expected_seq_i = model_next;
    ack_model(model_next);
    sent = cycle;
    link_up();
    tick(60);
    if (resent_after(sent) != "") fail($sformatf("link-up at the next sequence resent %s", resent_after(sent)));
    new_en = 1;
    wait_takes(4, 100);
    ack_all();
    figures = $sformatf("resent=%0d replays=%0d", replay_takes, replays_seen);
  endtask

  // random acks, naks and timeouts; every resent flit must be an unacked one with its stored contents
  task automatic test_random();
    reset_dut();
    replay_timeout_i = 300;
    replay_limit_i = 0;
    link_up();
    send_en = 1;
    new_en = 1;
    for (int i = 0; i < 3000; i++) begin
      period = chance(20) ? 16 : 4;
      case (rand32() % 8)
        0, 1, 2: peer_header(ACK_ACK, model_oldest + 8'(rand32() % (int'(SeqW'(model_next - model_oldest)) + 1)));
        3: nak_word(model_oldest + 8'(rand32() % (int'(SeqW'(model_next - model_oldest)) + 1)));
        4: peer_header(ACK_NAK, model_oldest + 8'(rand32() % (int'(SeqW'(model_next - model_oldest)) + 1)));
        5: nak_word(model_oldest - 8'(1 + rand32() % 32));
        default: tick(rand32() % 30);
      endcase
    end
    period = 4;
    ack_all();
    figures = $sformatf("new=%0d resent=%0d replays=%0d timeouts=%0d", new_takes, replay_takes, replays_seen,
                        timeouts_seen);
  endtask

  // A header that meets a replay timeout in K must still be taken. The cycle of the timeout is found in a first
  // run without the header, and the same run is repeated with the header, and in turns a nak word, landing
  // in the IN stage exactly when the expiry reaches K. The survivor's drop walk at a cold start then shows
  // whether the ack counted.
  int unsigned hdr_at_expiry;
  int unsigned hdr_nak_at_expiry;

  always @(posedge clk_i) begin
    if (rst_ni && dut.ev_hdr_q && dut.expire_q) begin
      hdr_at_expiry++;
      if (dut.ev_nak_q) hdr_nak_at_expiry++;
    end
  end

  task automatic cold_counts(output int unsigned got_stream, output int unsigned got_coh);
    send_en = 0;
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    tick(4);
    cold_start_i = 1'b1;
    tick(1);
    cold_start_i = 1'b0;
    got_stream = 0;
    got_coh = 0;
    repeat (40) begin
      got_stream += int'(drop_stream_o);
      got_coh += int'(drop_coh_o);
      tick(1);
    end
    model_next = '0;
    model_oldest = '0;
    for (int i = 0; i < 256; i++) image_valid[i] = 0;
  endtask

  // flits sent, none acked, then idle until the timeout; returns the first cycle after the link-up
  task automatic timeout_setup(output longint unsigned base);
    reset_dut();
    replay_timeout_i = 100;
    replay_limit_i = 0;
    link_up();
    base = cycle;
    send_en = 1;
    new_en = 1;
    wait_takes(8, 100);
    new_en = 0;
  endtask

  task automatic test_timeout_header();
    longint unsigned base;
    longint unsigned expiry;
    longint unsigned sent;
    int unsigned fired;
    int unsigned got_stream;
    int unsigned got_coh;
    int unsigned want_stream;
    int unsigned want_coh;
    int unsigned hits;
    int unsigned nak_hits;
    logic [SeqW-1:0] acked;
    flit_hdr_t hdr;
    string kinds[3] = '{"ack", "ack and nak word", "nak"};
    string counts = "";

    // calibration, the header registered in the cycle before the pulse of cnt_timeout_o
    timeout_setup(base);
    while (timeouts_seen == 0 && cycle - base < 400) @(negedge clk_i);
    if (timeouts_seen == 0) begin
      fail("no timeout in the calibration run");
      return;
    end
    expiry = timeout_at[0] - 2 - base;
    ack_all();

    for (int variant = 0; variant < 3; variant++) begin
      hits = hdr_at_expiry;
      nak_hits = hdr_nak_at_expiry;
      timeout_setup(base);
      acked = model_oldest + 8'd3;
      fired = timeouts_seen;
      while (cycle < base + expiry) tick(1);
      sent = cycle;
      hdr = '0;
      hdr.kind = FLIT_IDLE;
      hdr.seq = rx_expected_seq_o;
      hdr.ack_kind = (variant == 2) ? ACK_NAK : ACK_ACK;
      hdr.ack_seq = acked;
      rx_hdr_i = hdr;
      rx_hdr_valid_i = 1'b1;
      if (variant == 1) begin
        rx_nak_seq_i = model_oldest;
        rx_nak_valid_i = 1'b1;
      end
      ack_model(acked);
      @(negedge clk_i);
      #1;
      rx_hdr_valid_i = 1'b0;
      rx_nak_valid_i = 1'b0;
      tick(4);
      if (hdr_at_expiry == hits) fail($sformatf("%s: the header did not meet the expiry in K", kinds[variant]));
      if (variant == 1 && hdr_nak_at_expiry == nak_hits)
        fail("ack and nak word: the nak word did not meet the expiry in K");
      if (variant != 1 && timeouts_seen == fired) fail($sformatf("%s: no timeout with the header", kinds[variant]));

      // the resend starts at the ack, and no later header comes before the peer resets
      wait_replay_of(model_next - 8'd1, 200);
      if (!resent_in_order(sent, acked, model_next - 8'd1))
        fail($sformatf("%s at the timeout acked %0d, resent %s", kinds[variant], acked, resent_after(sent)));
      want_stream = 0;
      want_coh = 0;
      for (logic [SeqW-1:0] seq = acked; seq != model_next; seq++) begin
        want_stream += image_stream[seq];
        want_coh += image_coh[seq];
      end
      cold_counts(got_stream, got_coh);
      counts = {counts, $sformatf(" %0d/%0d of %0d/%0d", got_stream, got_coh, want_stream, want_coh)};
      if (got_stream != want_stream || got_coh != want_coh)
        fail($sformatf("%s at the timeout: cold start dropped %0d stream and %0d coherence messages, flits %0d on hold %0d and %0d",
                       kinds[variant], got_stream, got_coh, acked, want_stream, want_coh));
    end
    figures = $sformatf("expiry %0d cycles after the link-up, headers at an expiry=%0d, with a nak word=%0d, dropped%s",
                        expiry, hdr_at_expiry, hdr_nak_at_expiry, counts);
  endtask

  // resent flits leave at every flit time of the stand-in, at the flit times of x16, x8 and x4
  task automatic test_back_to_back();
    longint unsigned sent;
    int unsigned first;
    int unsigned gaps[3];
    int unsigned periods[3] = '{4, 8, 16};
    reset_dut();
    link_up();
    send_en = 1;
    for (int p = 0; p < 3; p++) begin
      period = periods[p];
      new_en = 1;
      wait_takes(24, 40 * period);
      new_en = 0;
      tick(2 * period + 8);
      first = replay_take_at.size();
      sent = cycle + 1;
      nak_word(model_oldest);
      wait_replay_of(model_next - 8'd1, 200 + 32 * period);
      if (!resent_in_order(sent, model_oldest, model_next - 8'd1))
        fail($sformatf("period %0d: nak from %0d resent %s", period, model_oldest, resent_after(sent)));
      gaps[p] = 0;
      for (int i = first + 1; i < replay_take_at.size(); i++) begin
        int unsigned gap;
        gap = int'(replay_take_at[i] - replay_take_at[i-1]);
        if (gap > gaps[p]) gaps[p] = gap;
      end
      if (gaps[p] != period)
        fail($sformatf("resent flits up to %0d cycles apart with a flit every %0d cycles", gaps[p], period));
      tick(2 * int'(rtt_i));
      peer_header(ACK_ACK, model_next);
      tick(12);
    end
    period = 4;
    ack_all();
    figures = $sformatf("widest gap %0d, %0d, %0d cycles at flit times 4, 8, 16 resent=%0d", gaps[0], gaps[1],
                        gaps[2], replay_takes);
  endtask

  // A nak word that arrives after the own up flag has dropped still acknowledges the flits before it, and it
  // never restarts. The cold run counts what a cold start drops after it. The warm run takes a link-up that
  // names the same sequence, which must resend once, and a repeat of the nak word after the link-up, which the
  // guard keeps from resending again.
  task automatic down_then_nak(output longint unsigned down);
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(14, 200);
    new_en = 0;
    tick(12);
    peer_header(ACK_ACK, model_oldest + 8'd3);
    tick(6);
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    down = cycle;
    tick(5);
  endtask

  task automatic test_nak_after_down();
    longint unsigned down;
    longint unsigned sent;
    logic [SeqW-1:0] acked;
    logic [SeqW-1:0] last;
    int unsigned got_stream;
    int unsigned got_coh;
    int unsigned want_stream;
    int unsigned want_coh;
    int unsigned replays;
    string counts = "";

    // cold, with a stale nak word after the good one
    down_then_nak(down);
    replays = replays_seen;
    acked = model_oldest + 8'd6;
    nak_word(acked);
    nak_word(acked - 8'd4);
    tick(40);
    if (replays_seen != replays || resent_after(down) != "")
      fail($sformatf("nak word with the up flag clear restarted: %0d pulses, resent %s", replays_seen - replays,
                     resent_after(down)));
    want_stream = 0;
    want_coh = 0;
    last = model_next - 8'd1;
    for (logic [SeqW-1:0] seq = acked; seq != model_next; seq++) begin
      want_stream += image_stream[seq];
      want_coh += image_coh[seq];
    end
    cold_counts(got_stream, got_coh);
    counts = $sformatf("%0d/%0d of %0d/%0d", got_stream, got_coh, want_stream, want_coh);
    if (got_stream != want_stream || got_coh != want_coh)
      fail($sformatf("nak word for %0d after the up flag dropped: cold start dropped %0d stream and %0d coherence messages, flits %0d to %0d hold %0d and %0d",
                     acked, got_stream, got_coh, acked, last, want_stream, want_coh));

    // warm, the link-up names the nak'd sequence
    down_then_nak(down);
    replays = replays_seen;
    acked = model_oldest + 8'd6;
    nak_word(acked);
    tick(40);
    if (replays_seen != replays || resent_after(down) != "")
      fail($sformatf("nak word with the up flag clear restarted: %0d pulses, resent %s", replays_seen - replays,
                     resent_after(down)));
    peer_expected_seq_i = acked;
    sent = cycle;
    link_up();
    wait_replay_of(model_next - 8'd1, 400);
    tick(8);
    nak_word(acked);
    tick(int'(rtt_i));
    if (!resent_in_order(sent, acked, model_next - 8'd1) || count_resent(sent, acked) != 1)
      fail($sformatf("warm link-up at %0d after a nak word while down resent %s", acked, resent_after(sent)));
    if (replays_seen != replays + 1)
      fail($sformatf("%0d replay pulses for a link-up after a nak word while down", replays_seen - replays));
    ack_all();
    figures = $sformatf("dropped %s, resent at the warm link-up %0d", counts, count_resent(sent, acked));
  endtask

  // The last acks before a peer reset can reach the unit in the two cycles up to the cold start: one held in the
  // IN stage when the cold start comes, the other on the inputs in the cold start cycle itself. Each case
  // counts the messages the walk reports against the flits from the furthest of those acks to N.
  task automatic cold_after_acks(input bit early_hdr, input logic [SeqW-1:0] early_hdr_seq, input bit early_nak,
                                 input logic [SeqW-1:0] early_nak_seq, input bit late_hdr,
                                 input logic [SeqW-1:0] late_hdr_seq, output string counts);
    flit_hdr_t hdr;
    logic [SeqW-1:0] from;
    int unsigned got_stream;
    int unsigned got_coh;
    int unsigned want_stream;
    int unsigned want_coh;
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(14, 200);
    new_en = 0;
    tick(12);
    peer_header(ACK_ACK, model_oldest + 8'd3);
    tick(6);
    send_en = 0;
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    tick(4);

    // cycle before the cold start
    hdr = '0;
    hdr.kind = FLIT_IDLE;
    hdr.seq = rx_expected_seq_o;
    hdr.ack_kind = ACK_ACK;
    hdr.ack_seq = early_hdr_seq;
    rx_hdr_i = hdr;
    rx_hdr_valid_i = early_hdr;
    rx_nak_seq_i = early_nak_seq;
    rx_nak_valid_i = early_nak;
    if (early_hdr) ack_model(early_hdr_seq);
    if (early_nak) ack_model(early_nak_seq);
    tick(1);

    // cold start cycle
    hdr.ack_seq = late_hdr_seq;
    rx_hdr_i = hdr;
    rx_hdr_valid_i = late_hdr;
    rx_nak_valid_i = 1'b0;
    if (late_hdr) ack_model(late_hdr_seq);
    cold_start_i = 1'b1;
    tick(1);
    rx_hdr_valid_i = 1'b0;
    cold_start_i = 1'b0;

    want_stream = 0;
    want_coh = 0;
    from = model_oldest;
    for (logic [SeqW-1:0] seq = from; seq != model_next; seq++) begin
      want_stream += image_stream[seq];
      want_coh += image_coh[seq];
    end
    got_stream = 0;
    got_coh = 0;
    repeat (40) begin
      got_stream += int'(drop_stream_o);
      got_coh += int'(drop_coh_o);
      tick(1);
    end
    if (got_stream != want_stream || got_coh != want_coh)
      fail($sformatf("acks up to the cold start reached %0d: dropped %0d stream and %0d coherence messages, flits %0d to %0d hold %0d and %0d",
                     from, got_stream, got_coh, from, model_next - 8'd1, want_stream, want_coh));
    counts = $sformatf("%0d/%0d of %0d/%0d", got_stream, got_coh, want_stream, want_coh);
    model_next = '0;
    model_oldest = '0;
    for (int i = 0; i < 256; i++) image_valid[i] = 0;
  endtask

  task automatic test_cold_ack();
    string counts[4];
    // header in the IN stage
    cold_after_acks(1, 8'd9, 0, 8'd0, 0, 8'd0, counts[0]);
    // nak word and header together in the IN stage, the header further
    cold_after_acks(1, 8'd11, 1, 8'd6, 0, 8'd0, counts[1]);
    // nak word in the IN stage, a header behind it in the cold start cycle
    cold_after_acks(0, 8'd0, 1, 8'd8, 1, 8'd5, counts[2]);
    // header in the cold start cycle
    cold_after_acks(0, 8'd0, 0, 8'd0, 1, 8'd12, counts[3]);
    figures = $sformatf("dropped %s, %s, %s, %s", counts[0], counts[1], counts[2], counts[3]);
  endtask

  // LINK-UP RESTART
  // The up flag of sent flits must rise exactly two cycles after up_flag_i and stay up. Until the first flit
  // is taken, every cycle with it set must show the sequence the peer expects as the idle sequence and as
  // any staged flit, and the first flit taken, resent or new, must be that one. The peer is up already, so
  // the link is up from the cycle after up_flag_i. The rise comes offset cycles before a stand-in choice.
  task automatic watch_linkup(input logic [SeqW-1:0] want, input int unsigned offset, input string what);
    int unsigned replay_seen;
    int unsigned new_seen;
    int up_after;
    bit taken;
    logic [SeqW-1:0] first;
    peer_expected_seq_i = want;
    do begin
      @(negedge clk_i);
      #1;
    end while (choice_wait != (offset + period - 1) % period);
    up_flag_i = 1'b1;
    replay_seen = replay_take_at.size();
    new_seen = new_take_at.size();
    up_after = -1;
    taken = 0;
    first = '0;
    for (int c = 0; c < 400 && !taken; c++) begin
      if (c == 1) link_up_i = 1'b1;
      #1;
      if (tx_up_o && up_after < 0) up_after = c;
      if (!tx_up_o && up_after >= 0) fail($sformatf("%s: tx_up_o fell %0d cycles after the up flag", what, c));
      if (tx_up_o && tx_idle_seq_o != want)
        fail($sformatf("%s: %0d cycles after the up flag the idle sequence is %0d, the peer expects %0d", what, c,
                       tx_idle_seq_o, want));
      if (tx_up_o && replay_valid_o && replay_flit_o[SeqW-1:0] != want)
        fail($sformatf("%s: %0d cycles after the up flag flit %0d is staged, the peer expects %0d", what, c,
                       replay_flit_o[SeqW-1:0], want));
      if (replay_take_at.size() > replay_seen) begin
        taken = 1;
        first = replay_take_seq[replay_seen];
      end else if (new_take_at.size() > new_seen) begin
        taken = 1;
        first = new_take_seq[new_seen];
      end
      @(negedge clk_i);
      #1;
    end
    if (up_after != 2) fail($sformatf("%s: tx_up_o rose %0d cycles after the up flag, 2 wanted", what, up_after));
    if (!taken) fail($sformatf("%s: no flit taken after the link-up", what));
    else if (first != want) fail($sformatf("%s: first flit after the link-up %0d, the peer expects %0d", what, first,
                                           want));
  endtask

  // twenty flits sent and four acked
  task automatic sent_and_acked();
    reset_dut();
    link_up();
    send_en = 1;
    new_en = 1;
    wait_takes(20, 400);
    new_en = 0;
    tick(20);
    peer_header(ACK_ACK, model_oldest + 8'd4);
    tick(6);
  endtask

  task automatic test_linkup_restart();
    longint unsigned sent;
    logic [SeqW-1:0] from;
    logic [SeqW-1:0] want;
    int unsigned resent_runs;
    resent_runs = 0;

    // The link drops during a replay, with the next resent flit staged, and the link-up names the start of
    // that replay. A flit every 8 cycles leaves the staged flit waiting.
    for (int offset = 0; offset < 4; offset++) begin
      period = 8;
      sent_and_acked();
      from = model_oldest;
      nak_word(from);
      wait_replay_of(from + 8'd2, 200);
      sent = cycle;
      while (!(replay_valid_o && replay_flit_o[SeqW-1:0] == from + 8'd3) && cycle - sent < 40) tick(1);
      if (!replay_valid_o || count_resent(sent, from + 8'd3) != 0) fail("flit 3 after the nak not staged and waiting");
      up_flag_i = 1'b0;
      link_up_i = 1'b0;
      tick(30);
      sent = cycle;
      watch_linkup(from, offset, $sformatf("replay cut, choice %0d cycles after the up flag", offset));
      wait_replay_of(model_next - 8'd1, 400);
      if (!resent_in_order(sent, from, model_next - 8'd1))
        fail($sformatf("link-up naming %0d during a replay resent %s", from, resent_after(sent)));
      else resent_runs++;
      ack_all();
    end

    // unacked flits and no replay, the link-up names a flit inside the window
    for (int offset = 0; offset < 4; offset++) begin
      period = 4;
      sent_and_acked();
      up_flag_i = 1'b0;
      link_up_i = 1'b0;
      tick(30);
      want = model_oldest + 8'd3;
      ack_model(want);
      sent = cycle;
      watch_linkup(want, offset, $sformatf("link-up inside the window, choice %0d cycles after the up flag", offset));
      wait_replay_of(model_next - 8'd1, 400);
      if (!resent_in_order(sent, want, model_next - 8'd1))
        fail($sformatf("link-up naming %0d resent %s", want, resent_after(sent)));
      else resent_runs++;
      ack_all();
    end

    // the link-up names N, and new flits wait for the up flag
    sent_and_acked();
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    tick(30);
    want = model_next;
    ack_model(want);
    new_en = 1;
    sent = cycle;
    watch_linkup(want, 1, "link-up at the next sequence");
    if (resent_after(sent) != "") fail($sformatf("link-up at the next sequence resent %s", resent_after(sent)));
    ack_all();

    // cold link-up
    sent_and_acked();
    begin
      int unsigned got_stream;
      int unsigned got_coh;
      cold_counts(got_stream, got_coh);
    end
    send_en = 1;
    new_en = 1;
    watch_linkup(8'd0, 1, "cold link-up");
    ack_all();
    figures = $sformatf("link-ups with a resend in order=%0d new=%0d resent=%0d", resent_runs, new_takes, replay_takes);
  endtask

  // times a sequence was taken for resending after a cycle
  function automatic int unsigned count_resent(input longint unsigned from, input logic [SeqW-1:0] seq);
    int unsigned count;
    count = 0;
    foreach (replay_take_at[i]) if (replay_take_at[i] > from && replay_take_seq[i] == seq) count++;
    return count;
  endfunction

  // TEST CONTROL
  initial begin
    int unsigned seed;
    compare_mask = '1;
    compare_mask[15:8] = '0;
    compare_mask[17:16] = '0;
    compare_mask[8*SlotMapByte+30] = 1'b0;
    compare_mask[8*Crc0Byte+:32] = '0;
    compare_mask[8*Crc1Byte+:32] = '0;
    errors = 0;
    cycle = 0;
    period = 4;
    send_en = 0;
    new_en = 0;
    choice_wait = 0;
    store_left = 0;
    staged_q = 0;
    new_takes = 0;
    replay_takes = 0;
    replays_seen = 0;
    timeouts_seen = 0;
    retrains_seen = 0;
    naks_counted = 0;
    hdr_at_expiry = 0;
    hdr_nak_at_expiry = 0;
    nak_reqs = 0;
    nak_cancels = 0;
    nak_words = 0;
    nak_pending = 0;
    nak_due = 0;
    for (int i = 0; i < 8; i++) oldest_hist[i] = '0;
    figures = "";
    rst_ni = 1'b0;
    up_flag_i = 1'b0;
    link_up_i = 1'b0;
    cold_start_i = 1'b0;
    peer_expected_seq_i = '0;
    rtt_i = 16'd60;
    replay_timeout_i = 16'd4000;
    replay_limit_i = 8'd0;
    nak_timer_i = 16'd256;
    tx_new_take_i = 1'b0;
    tx_new_stream_i = '0;
    tx_new_coh_i = '0;
    store_valid_i = 1'b0;
    store_beat_i = '0;
    store_data_i = '0;
    replay_take_i = 1'b0;
    rx_hdr_valid_i = 1'b0;
    rx_hdr_i = '0;
    rx_nak_valid_i = 1'b0;
    rx_nak_seq_i = '0;
    tx_nak_sent_i = 1'b0;
    model_next = '0;
    model_oldest = '0;
    for (int i = 0; i < 256; i++) image_valid[i] = 0;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "nak";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    case (test_name)
      "nak":       test_nak();
      "stale":     test_stale();
      "timeout":   test_timeout();
      "window":    test_window();
      "wrap":      test_wrap();
      "receive":   test_receive();
      "outside":   test_outside();
      "nak_timer": test_nak_timer();
      "cold":      test_cold();
      "warm":      test_warm();
      "random":    test_random();
      "timeout_header": test_timeout_header();
      "back_to_back": test_back_to_back();
      "nak_after_down": test_nak_after_down();
      "cold_ack":  test_cold_ack();
      "linkup_restart": test_linkup_restart();
      default:     fail($sformatf("no test named %s", test_name));
    endcase
    tick(20);
    if (retrains_seen != 0 && test_name != "timeout") fail($sformatf("%0d retrain pulses", retrains_seen));
    if (naks_counted != nak_words) fail($sformatf("%0d nak count pulses, %0d nak words sent", naks_counted, nak_words));
    if (errors == 0) $display("PASS replay_%s seed=%0d cycles=%0d %s", test_name, seed, cycle, figures);
    else $display("FAIL replay_%s seed=%0d cycles=%0d errors=%0d %s", test_name, seed, cycle, errors, figures);
    $finish;
  end

  initial begin
    #20000000;
    fail("watchdog: 1,000,000 cycles");
    $display("FAIL replay_%s errors=%0d watchdog", test_name, errors);
    $finish;
  end

endmodule
