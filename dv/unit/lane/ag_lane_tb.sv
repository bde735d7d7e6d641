// The checkers below keep their models in blocking order inside clocked blocks.
// verilator lint_off BLKSEQ
module ag_lane_tb;
  import ag_pkg::*;

  localparam int unsigned MaxErrors = 12;
  localparam int unsigned MaxSkew = 96;  // UI
  localparam int unsigned DeskewSkew = 224;  // UI, seven words, the most the deskew buffers take
  localparam int unsigned HistWords = 8;
  localparam int unsigned HistW = HistWords * LaneW;
  localparam int unsigned LockLimit = 256;  // lock bound of the specification, Lanes
  int unsigned lock_limit = LockLimit;  // the lock restart test bounds the lock after its last wrong marker
  localparam int unsigned AlignGap = 16;  // cycles between align markers
  // After the last wrong marker: up to two markers to regain a bit offset, one missed as the deskew
  // restarts, the start marker and two right ones, and one period for skew, buffer and pipeline.
  localparam int unsigned RestartLockMax = 7 * AlignGap;
  // a nak requested with nothing in the way leaves within this many cycles
  localparam int unsigned NakLatMax = LaneTxLat + 2;

  typedef logic [NumLanes-1:0][LaneW-1:0] lanes_t;

  logic                                    clk_i;
  logic                                    rst_ni;

  // CONFIGURATION
  lane_mode_e                              mode_a;  // sending instance
  lane_mode_e                              mode_b;  // receiving instance
  width_e                                  width;
  lane_map_t                               tx_map;
  lane_map_t                               rx_map;
  logic                                    rx_reverse;
  logic       [        15:0]               am_interval;
  logic       [        15:0]               am_interval_b;
  logic       [        15:0]               b_interval;  // receiver's own interval, 0 to follow A
  logic       [         7:0]               pattern_err_max;
  logic                                    pattern_clear;

  // INSTANCE A, TRANSMIT SIDE UNDER TEST
  lanes_t                                  lane_tx_a;
  lanes_t                                  lane_rx_a;
  logic       [   BeatW-1:0]               tx_beat_a;
  logic                                    tx_beat_valid_a;
  logic                                    tx_beat_sof_a;
  logic                                    tx_beat_ready_a;
  logic                                    tx_marker_notice_a;
  logic                                    tx_flit_launch_a;
  logic                                    tx_nak_req_a;
  logic       [    SeqW-1:0]               tx_nak_seq_a;
  logic                                    tx_nak_hold_a;
  logic                                    tx_nak_sent_a;
  // receive outputs of A and transmit outputs of B face the unchecked return direction
  // verilator lint_off UNUSEDSIGNAL
  logic       [   BeatW-1:0]               rx_beat_a;
  logic                                    rx_beat_valid_a;
  logic                                    rx_beat_sof_a;
  logic                                    rx_flit_arrive_a;
  logic                                    rx_nak_valid_a;
  logic       [    SeqW-1:0]               rx_nak_seq_a;
  logic       [NumLanes-1:0]               rx_pattern_good_a;
  logic       [NumLanes-1:0][LaneIdxW-1:0] rx_pattern_lane_a;
  logic                                    rx_locked_a;
  logic                                    rx_flit_mode_a;
  logic       [NumLanes-1:0]               rx_marker_err_a;
  // verilator lint_on UNUSEDSIGNAL

  // INSTANCE B, RECEIVE SIDE UNDER TEST
  lanes_t                                  lane_tx_b;
  lanes_t                                  lane_rx_b;
  logic       [   BeatW-1:0]               tx_beat_b;
  logic                                    tx_beat_valid_b;
  logic                                    tx_beat_sof_b;
  logic                                    tx_beat_ready_b;
  // verilator lint_off UNUSEDSIGNAL
  logic                                    tx_marker_notice_b;
  logic                                    tx_flit_launch_b;
  logic                                    tx_nak_sent_b;
  // verilator lint_on UNUSEDSIGNAL
  logic       [   BeatW-1:0]               rx_beat_b;
  logic                                    rx_beat_valid_b;
  logic                                    rx_beat_sof_b;
  logic                                    rx_flit_arrive_b;
  logic                                    rx_nak_valid_b;
  logic       [    SeqW-1:0]               rx_nak_seq_b;
  logic       [NumLanes-1:0]               rx_pattern_good_b;
  logic       [NumLanes-1:0][LaneIdxW-1:0] rx_pattern_lane_b;
  logic                                    rx_locked_b;
  logic                                    rx_flit_mode_b;
  logic       [NumLanes-1:0]               rx_marker_err_b;

  ag_lane lane_a (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_a),
      .width_i           (width),
      .tx_map_i          (tx_map),
      .rx_map_i          (rx_map),
      .rx_reverse_i      (rx_reverse),
      .am_interval_i     (am_interval),
      .pattern_err_max_i (pattern_err_max),
      .pattern_clear_i   (pattern_clear),
      .lane_tx_o         (lane_tx_a),
      .lane_rx_i         (lane_rx_a),
      .tx_beat_i         (tx_beat_a),
      .tx_beat_valid_i   (tx_beat_valid_a),
      .tx_beat_sof_i     (tx_beat_sof_a),
      .tx_beat_ready_o   (tx_beat_ready_a),
      .tx_marker_notice_o(tx_marker_notice_a),
      .tx_flit_launch_o  (tx_flit_launch_a),
      .tx_nak_req_i      (tx_nak_req_a),
      .tx_nak_cancel_i   (1'b0),
      .tx_nak_seq_i      (tx_nak_seq_a),
      .tx_nak_hold_i     (tx_nak_hold_a),
      .tx_nak_sent_o     (tx_nak_sent_a),
      .rx_beat_o         (rx_beat_a),
      .rx_beat_valid_o   (rx_beat_valid_a),
      .rx_beat_sof_o     (rx_beat_sof_a),
      .rx_flit_arrive_o  (rx_flit_arrive_a),
      .rx_nak_valid_o    (rx_nak_valid_a),
      .rx_nak_seq_o      (rx_nak_seq_a),
      .rx_pattern_good_o (rx_pattern_good_a),
      .rx_pattern_lane_o (rx_pattern_lane_a),
      .rx_locked_o       (rx_locked_a),
      .rx_flit_mode_o    (rx_flit_mode_a),
      .rx_marker_err_o   (rx_marker_err_a)
  );

  ag_lane lane_b (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_b),
      .width_i           (width),
      .tx_map_i          (tx_map),
      .rx_map_i          (rx_map),
      .rx_reverse_i      (rx_reverse),
      .am_interval_i     (am_interval_b),
      .pattern_err_max_i (pattern_err_max),
      .pattern_clear_i   (pattern_clear),
      .lane_tx_o         (lane_tx_b),
      .lane_rx_i         (lane_rx_b),
      .tx_beat_i         (tx_beat_b),
      .tx_beat_valid_i   (tx_beat_valid_b),
      .tx_beat_sof_i     (tx_beat_sof_b),
      .tx_beat_ready_o   (tx_beat_ready_b),
      .tx_marker_notice_o(tx_marker_notice_b),
      .tx_flit_launch_o  (tx_flit_launch_b),
      .tx_nak_req_i      (1'b0),
      .tx_nak_cancel_i   (1'b0),
      .tx_nak_seq_i      ('0),
      .tx_nak_hold_i     (1'b0),
      .tx_nak_sent_o     (tx_nak_sent_b),
      .rx_beat_o         (rx_beat_b),
      .rx_beat_valid_o   (rx_beat_valid_b),
      .rx_beat_sof_o     (rx_beat_sof_b),
      .rx_flit_arrive_o  (rx_flit_arrive_b),
      .rx_nak_valid_o    (rx_nak_valid_b),
      .rx_nak_seq_o      (rx_nak_seq_b),
      .rx_pattern_good_o (rx_pattern_good_b),
      .rx_pattern_lane_o (rx_pattern_lane_b),
      .rx_locked_o       (rx_locked_b),
      .rx_flit_mode_o    (rx_flit_mode_b),
      .rx_marker_err_o   (rx_marker_err_b)
  );

  assign am_interval_b = (b_interval != '0) ? b_interval : am_interval;

  // the return direction only keeps instance A's receiver fed, and its outputs are not checked
  assign lane_rx_a = lane_tx_b;

  initial clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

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

  function automatic logic [BeatW-1:0] rand_beat();
    logic [BeatW-1:0] beat;
    for (int i = 0; i < BeatW / 32; i++) beat[i*32+:32] = rand32();
    return beat;
  endfunction

  // REFERENCE SCRAMBLER
  // returns the next state above the scrambled word
  function automatic logic [ScrW+LaneW-1:0] scramble(input logic [ScrW-1:0] state,
                                                     input logic [LaneW-1:0] data);
    logic [LaneW-1:0] result;
    logic             out;
    for (int i = 0; i < LaneW; i++) begin
      out = state[22] ^ state[17];
      state = {state[21:0], out};
      result[i] = data[i] ^ out;
    end
    return {state, result};
  endfunction

  function automatic logic [LaneW-1:0] pattern_word(input logic [7:0] lane);
    ctrl_word_t word;
    word.code  = CodePattern;
    word.field = lane;
    word.check = ~lane;
    return word;
  endfunction

  // ERRORS
  int unsigned     errors;
  string           first_error;
  longint unsigned cycle;

  function automatic void fail(input string text);
    if (errors == 0) first_error = text;
    if (errors < MaxErrors) $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic int unsigned rx_lane(input int unsigned tx_lane);
    return rx_reverse ? NumLanes - 1 - tx_lane : tx_lane;
  endfunction

  // LINK MODEL SETTINGS
  int unsigned lanes_k;
  int unsigned skew[NumLanes];  // UI per sending physical lane
  logic [NumLanes-1:0] dead;  // sending physical lanes that carry noise
  int unsigned nak_pct;
  int unsigned hold_pct;
  int unsigned nak_corrupt_pct;  // nak words with lane 0 corrupted
  int unsigned flit_flip_pct;  // markers with the flit-mode bit flipped on a minority of lanes
  int unsigned marker_corrupt_pct[NumLanes];
  int unsigned prbs_errors[NumLanes];  // pattern-mode word errors still to inject
  int unsigned word_flip_pct;  // minority control-code corruption
  bit source_on;
  bit no_naks;  // debug switch
  bit loss_expected;  // markers are further apart than the receiver allows

  // ALIGN MARKER CORRUPTION
  int unsigned restart_left;  // markers still to corrupt
  int unsigned restart_skip;  // right markers before the next wrong one
  int unsigned restart_skip_max;
  bit restart_skip_random;
  int unsigned restart_lane[2];  // logical lanes that may be hit
  int unsigned restart_lane_count;
  bit restart_any_field;  // lane field and whole word besides the count
  bit restart_watch;
  int unsigned restart_corrupted;
  int unsigned restart_words;  // lane words corrupted
  longint unsigned restart_last_at;  // wire cycle of the last wrong marker
  longint unsigned restart_lock_at;

  // FIGURES
  longint unsigned beats_sent;
  longint unsigned beats_received;
  longint unsigned flits_launched;
  longint unsigned flits_arrived;
  longint unsigned markers_seen;
  longint unsigned naks_requested;
  longint unsigned naks_sent;
  longint unsigned naks_received;
  longint unsigned naks_corrupted;
  longint unsigned naks_ignored;  // no sequence on more than half of the lanes
  longint unsigned flit_bits_flipped;
  longint unsigned markers_corrupted;
  longint unsigned minority_corrupted;
  int unsigned marker_injected[NumLanes];  // per receiving physical lane
  int unsigned marker_reported[NumLanes];
  int unsigned nak_lat_min;
  int unsigned nak_lat_max;
  int lane_delay;  // flit launch to flit arrival
  int arrive_to_beat;  // flit arrival to its first beat
  int nak_rx_delay;  // nak word on the wire to rx_nak_valid_o
  int unsigned notice_lead_min;
  int marker_gap_min;  // flit markers, cycles from the marker before
  int plain_gap_max;  // flit starts without a marker, the same
  int unsigned beat_lat_min;
  int unsigned beat_lat_max;

  // TRANSMIT SOURCE
  // Stands in for the framer: a valid beat in every cycle of flit mode, start of flit on every fourth.
  logic [BeatW-1:0] tx_expect_beat[$];  // accepted beats, for the wire decoder
  logic tx_expect_sof[$];
  longint unsigned tx_expect_at[$];
  logic [BeatW-1:0] rx_expect_beat[$];  // accepted beats, for the receiver check
  logic rx_expect_sof[$];
  longint unsigned rx_expect_at[$];
  int unsigned beat_count;
  longint unsigned last_ready;
  int unsigned b_beat_count;

  task automatic source_step();
    if (!rst_ni) begin
      tx_beat_valid_a <= 1'b0;
      tx_beat_sof_a <= 1'b0;
      tx_beat_a <= '0;
      tx_beat_valid_b <= 1'b0;
      tx_beat_sof_b <= 1'b0;
      tx_beat_b <= '0;
      beat_count   = 0;
      b_beat_count = 0;
    end else begin
      // ready pacing, never faster than one beat time
      if (tx_beat_ready_a && mode_a == LANE_FLIT) begin
        if (last_ready != 0 && cycle - last_ready < 64'(16 / lanes_k))
          fail(
              $sformatf(
              "tx_beat_ready_o after %0d cycles, a beat takes %0d", cycle - last_ready, 16 / lanes_k
              ));
        last_ready = cycle;
        if (!tx_beat_valid_a) fail("tx_beat_ready_o high in flit mode without a beat to take");
      end
      if (tx_beat_valid_a && tx_beat_ready_a) begin
        tx_expect_beat.push_back(tx_beat_a);
        tx_expect_sof.push_back(tx_beat_sof_a);
        tx_expect_at.push_back(cycle);
        rx_expect_beat.push_back(tx_beat_a);
        rx_expect_sof.push_back(tx_beat_sof_a);
        rx_expect_at.push_back(cycle);
        beat_count++;
        beats_sent++;
      end
      // the first beat waits before the mode changes, so it is there for the first ready
      if (source_on) begin
        if (!tx_beat_valid_a || tx_beat_ready_a) begin
          tx_beat_valid_a <= 1'b1;
          tx_beat_sof_a <= (beat_count % FlitBeats) == 0;
          tx_beat_a <= rand_beat();
        end
      end else begin
        tx_beat_valid_a <= 1'b0;
        beat_count = 0;
        last_ready = 0;
      end

      // instance B sends idle beats so that its own framing contract holds
      if (tx_beat_valid_b && tx_beat_ready_b) b_beat_count++;
      if (mode_b == LANE_FLIT) begin
        tx_beat_valid_b <= 1'b1;
        tx_beat_sof_b   <= (b_beat_count % FlitBeats) == 0;
      end else begin
        tx_beat_valid_b <= 1'b0;
        b_beat_count = 0;
      end
    end
  endtask

  // NAK REQUESTS AND HOLD
  // A request is a one-cycle pulse, and no new one is made until the last has been sent. The sequence is held
  // until then, because the lane takes it when it plans the word.
  logic [SeqW-1:0] nak_wire_seq[$];  // requested, not yet on the wire
  longint unsigned nak_wire_req[$];
  logic [SeqW-1:0] nak_rx_seq[$];  // on the wire, not yet reported by the receiver
  longint unsigned nak_rx_at[$];
  int unsigned hold_left;
  logic [LaneTxLat+1:0] hold_history;  // bit i: hold was high i cycles ago
  bit nak_obstructed;  // hold or a marker met the pending request

  task automatic nak_step();
    if (!rst_ni) begin
      tx_nak_req_a  <= 1'b0;
      tx_nak_seq_a  <= '0;
      tx_nak_hold_a <= 1'b0;
      hold_left = 0;
    end else begin
      tx_nak_req_a <= 1'b0;
      if (source_on && mode_a == LANE_FLIT && nak_wire_seq.size() == 0 && !tx_nak_req_a && !no_naks &&
          chance(
              nak_pct
          )) begin
        tx_nak_req_a <= 1'b1;
        tx_nak_seq_a <= 8'(rand32());
      end
      if (tx_nak_req_a) begin
        nak_wire_seq.push_back(tx_nak_seq_a);
        nak_wire_req.push_back(cycle);
        nak_obstructed = 1'b0;
        naks_requested++;
      end
      if (hold_left != 0) hold_left--;
      else if (source_on && mode_a == LANE_FLIT && chance(hold_pct)) hold_left = 1 + rand32() % 12;
      tx_nak_hold_a <= hold_left != 0;
    end
  endtask

  // WIRE DECODER
  // Decodes instance A's lane words with its own striping and scrambler and checks the transmit contract.
  lane_mode_e wire_mode;
  logic [ScrW-1:0] wire_scr[MaxActive];
  bit wire_scr_valid;
  bit wire_flit_started;  // a flit-mode marker has gone out
  bit wire_after_marker;  // the next word must start a flit
  logic [BeatW-1:0] wire_beat;
  int unsigned wire_word;  // word of the beat being assembled
  longint unsigned wire_beat_start;
  longint unsigned wire_marker_at;
  longint unsigned wire_naks_since;  // nak words since that marker, not counted in the interval
  bit wire_marker_seen;
  logic [6:0] wire_marker_count;
  longint unsigned wire_flit_start;  // wire cycle of the last flit start
  int unsigned      pattern_pos[NumLanes];  // word within the pattern block, 32 until the first pattern word
  logic [ScrW-1:0] pattern_scr[NumLanes];
  int unsigned mode_age;  // cycles since mode_a changed
  int unsigned reset_edges;
  longint unsigned notice_since;  // first cycle of the current notice run
  bit notice_run;
  longint unsigned notice_pending[$];  // notice cycles waiting for the next flit start
  longint unsigned marker_wanted_at;  // wire cycle where a noticed marker must be
  logic [NumLanes-1:0][LaneW-1:0] flips;  // corruption applied by the link model
  bit wire_in_sof_beat;  // assembling beat 0 of a flit
  int wire_sof_nak;  // nak words inside it
  int flit_nak_inside[$];  // per flit, nak words inside beat 0

  typedef enum int unsigned {
    WORD_DATA,
    WORD_MARKER,
    WORD_NAK
  } word_kind_e;

  function automatic void wire_restart();
    wire_in_sof_beat = 1'b0;
    wire_sof_nak = 0;
    wire_scr_valid = 1'b0;
    wire_flit_started = 1'b0;
    wire_after_marker = 1'b0;
    wire_word = 0;
    wire_marker_seen = 1'b0;
    wire_naks_since = 0;
    notice_run = 1'b0;
    notice_pending.delete();
    marker_wanted_at = 0;
    for (int p = 0; p < NumLanes; p++) pattern_pos[p] = PatternBlockWords;
  endfunction

  function automatic void wire_pattern(input lanes_t words);
    logic [LaneW-1:0] expected;
    for (int p = 0; p < NumLanes; p++) begin
      if (pattern_pos[p] == PatternBlockWords) begin
        if (words[p] == pattern_word(8'(p))) begin
          pattern_pos[p] = 1;
          pattern_scr[p] = scr_seed(p);
        end
        continue;
      end
      if (pattern_pos[p] == 0) begin
        expected = pattern_word(8'(p));
        pattern_scr[p] = scr_seed(p);
      end else begin
        {pattern_scr[p], expected} = scramble(pattern_scr[p], '0);
      end
      if (words[p] != expected)
        fail($sformatf(
             "pattern lane %0d word %0d is %h, expected %h", p, pattern_pos[p], words[p], expected
             ));
      pattern_pos[p] = (pattern_pos[p] + 1) % PatternBlockWords;
    end
  endfunction

  function automatic word_kind_e wire_classify(input lanes_t words);
    int unsigned markers = 0;
    int unsigned naks = 0;
    for (int l = 0; l < int'(lanes_k); l++) begin
      if (words[tx_map[l]][31:16] == CodeMarker) markers++;
      if (words[tx_map[l]][31:16] == CodeNak) naks++;
    end
    if (markers == lanes_k) return WORD_MARKER;
    if (naks == lanes_k) return WORD_NAK;
    // random data matches a code on a single lane now and then, never on all of them
    if (markers + naks > 1 && lanes_k > 4)
      fail($sformatf("control code on %0d of %0d lanes", markers + naks, lanes_k));
    return WORD_DATA;
  endfunction

  // the classifier has matched the code bits already
  // verilator lint_off UNUSEDSIGNAL
  function automatic void wire_marker(input lanes_t words);
    ctrl_word_t word;
    ctrl_word_t first = words[tx_map[0]];
    bit         flit_mode = first.check[7];
    markers_seen++;
    for (int l = 0; l < int'(lanes_k); l++) begin
      word = words[tx_map[l]];
      if (int'(word.field) != l)
        fail($sformatf("marker on logical lane %0d names lane %0d", l, word.field));
      if (word.check != first.check) fail("marker check bytes differ between lanes");
    end
    if (wire_mode == LANE_ALIGN && flit_mode) fail("flit-mode marker in align mode");
    if (wire_mode == LANE_FLIT && wire_flit_started && !flit_mode)
      fail("align marker after the first flit marker");
    if (wire_after_marker) fail("marker directly after a flit-mode marker");
    if (wire_marker_seen) begin
      if (first.check[6:0] != wire_marker_count + 7'd1)
        fail($sformatf("marker count %0d after %0d", first.check[6:0], wire_marker_count));
      if (wire_mode == LANE_ALIGN && cycle - wire_marker_at != 64'd16)
        fail($sformatf("align markers %0d cycles apart", cycle - wire_marker_at));
      if (wire_mode == LANE_FLIT && flit_mode && wire_flit_started &&
          cycle - wire_marker_at - wire_naks_since < 64'(am_interval))
        fail($sformatf(
             "flit marker %0d cycles (%0d nak words) after the last, interval %0d",
             cycle - wire_marker_at,
             wire_naks_since,
             am_interval
             ));
      if (wire_mode == LANE_FLIT && flit_mode && wire_flit_started && int'(cycle - wire_marker_at) < marker_gap_min)
        marker_gap_min = int'(cycle - wire_marker_at);
    end
    if (wire_mode == LANE_FLIT && flit_mode) begin
      // notice must have been up for a full flit time
      if (wire_flit_started) begin
        if (!notice_run || cycle - notice_since < 64'(width_cycles(width)))
          fail($sformatf(
               "marker with tx_marker_notice_o up for %0d cycles",
               notice_run ? cycle - notice_since : 0
               ));
        else if (int'(cycle - notice_since) < notice_lead_min)
          notice_lead_min = int'(cycle - notice_since);
      end
      wire_flit_started = 1'b1;
      wire_after_marker = 1'b1;
    end
    wire_marker_seen = 1'b1;
    wire_marker_at = cycle;
    wire_naks_since = 0;
    wire_marker_count = first.check[6:0];
    for (int l = 0; l < MaxActive; l++) wire_scr[l] = scr_seed(l);
    wire_scr_valid = 1'b1;
  endfunction

  function automatic void wire_nak(input lanes_t words);
    ctrl_word_t  word;
    ctrl_word_t  first = words[tx_map[0]];
    int unsigned latency;
    for (int l = 0; l < int'(lanes_k); l++) begin
      word = words[tx_map[l]];
      if (word != first) fail("nak words differ between lanes");
    end
    if (first.check != ~first.field) fail("nak check byte is not the inverted sequence");
    if (wire_mode != LANE_FLIT) fail("nak word outside flit mode");
    if (wire_after_marker) fail("nak word between a flit marker and its flit");
    if (!tx_nak_sent_a) fail("nak word without tx_nak_sent_o");
    if (hold_history == '1) fail("nak word while tx_nak_hold_i was high");
    if (nak_wire_seq.size() == 0) begin
      fail("nak word without a request");
    end else begin
      if (first.field != nak_wire_seq[0])
        fail($sformatf("nak word carries sequence %0d, requested %0d", first.field, nak_wire_seq[0]
             ));
      latency = int'(cycle - nak_wire_req[0]);
      if (!nak_obstructed && latency > NakLatMax)
        fail($sformatf("nak word %0d cycles after an unobstructed request", latency));
      if (latency < nak_lat_min) nak_lat_min = latency;
      if (latency > nak_lat_max) nak_lat_max = latency;
      void'(nak_wire_seq.pop_front());
      void'(nak_wire_req.pop_front());
    end
    nak_rx_seq.push_back(first.field);
    nak_rx_at.push_back(cycle);
    if (wire_in_sof_beat && wire_word != 0) wire_sof_nak++;
    naks_sent++;
    wire_naks_since++;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic void wire_data(input lanes_t words);
    int unsigned             cycles_per_beat = 16 / lanes_k;
    logic        [LaneW-1:0] plain;
    if (!wire_scr_valid) return;
    for (int l = 0; l < int'(lanes_k); l++) begin
      {wire_scr[l], plain} = scramble(wire_scr[l], words[tx_map[l]]);
      if (wire_mode == LANE_ALIGN) begin
        if (plain != '0) fail($sformatf("align lane %0d carries %h after descrambling", l, plain));
      end else begin
        wire_beat[(wire_word*lanes_k+l)*LaneW+:LaneW] = plain;
      end
    end
    if (wire_mode != LANE_FLIT || !wire_flit_started) return;
    if (wire_word == 0) begin
      wire_beat_start = cycle;
      if (tx_expect_beat.size() == 0) begin
        fail("data on the wire with no beat accepted");
        return;
      end
      if (tx_expect_sof[0]) begin
        if (cycle - tx_expect_at[0] != 64'(LaneTxLat))
          fail($sformatf(
               "flit start accepted in cycle %0d on the wire in cycle %0d, LaneTxLat %0d",
               tx_expect_at[0],
               cycle,
               LaneTxLat
               ));
        if (!tx_flit_launch_a) fail("flit start on the wire without tx_flit_launch_o");
        if (!wire_after_marker && wire_marker_seen &&
            cycle - wire_marker_at - wire_naks_since >= 64'(am_interval))
          fail($sformatf(
               "flit boundary %0d cycles (%0d nak words) after the last marker, interval %0d",
               cycle - wire_marker_at,
               wire_naks_since,
               am_interval
               ));
        if (!wire_after_marker && wire_marker_seen && int'(cycle - wire_marker_at) > plain_gap_max)
          plain_gap_max = int'(cycle - wire_marker_at);
        wire_flit_start = cycle;
        wire_in_sof_beat = 1'b1;
        wire_sof_nak = 0;
        flits_launched++;
      end else if (wire_after_marker) begin
        fail("the word after a flit marker is not the start of a flit");
      end
    end
    wire_after_marker = 1'b0;
    wire_word++;
    if (wire_word == cycles_per_beat) begin
      wire_word = 0;
      if (wire_beat != tx_expect_beat[0])
        fail($sformatf("beat accepted in cycle %0d differs on the wire", tx_expect_at[0]));
      if (wire_in_sof_beat) flit_nak_inside.push_back(wire_sof_nak);
      wire_in_sof_beat = 1'b0;
      void'(tx_expect_beat.pop_front());
      void'(tx_expect_sof.pop_front());
      void'(tx_expect_at.pop_front());
    end
  endfunction

  // marker notice: a noticed cycle needs a marker before the next flit start accepted from then on
  function automatic void notice_check(input word_kind_e kind);
    if (tx_marker_notice_a && wire_mode == LANE_FLIT && wire_flit_started) begin
      if (!notice_run) notice_since = cycle;
      notice_run = 1'b1;
      if (kind != WORD_MARKER) notice_pending.push_back(cycle);
    end else begin
      notice_run = 1'b0;
    end
    if (tx_beat_valid_a && tx_beat_ready_a && tx_beat_sof_a) begin
      if (notice_pending.size() != 0) marker_wanted_at = cycle + 1;
      notice_pending.delete();
    end
  endfunction

  function automatic void decode_step();
    word_kind_e  kind = WORD_DATA;
    bit          active;
    int unsigned bit_index;
    flips = '0;
    if (!rst_ni) begin
      wire_mode = LANE_OFF;
      mode_age  = 0;
      if (reset_edges > 1) begin
        if (lane_tx_a != '0) fail("lanes not zero in reset");
        if (tx_beat_ready_a || tx_flit_launch_a || tx_nak_sent_a || rx_beat_valid_b || rx_nak_valid_b ||
            rx_locked_b || rx_marker_err_b != '0)
          fail("valid, ready or pulse output high in reset");
      end
      return;
    end
    if (mode_a != wire_mode) begin
      if (mode_a != LANE_FLIT || wire_mode != LANE_ALIGN) wire_restart();
      wire_mode = mode_a;
      mode_age  = 0;
    end else if (mode_age < 1000) begin
      mode_age++;
    end
    hold_history = {hold_history[LaneTxLat:0], tx_nak_hold_a};
    // words still in the pipeline may follow a change of mode
    if (mode_age > LaneTxLat + 1) begin
      for (int p = 0; p < NumLanes; p++) begin
        active = 1'b0;
        for (int l = 0; l < int'(lanes_k); l++) if (int'(tx_map[l]) == p) active = 1'b1;
        if (wire_mode == LANE_OFF || (wire_mode != LANE_PATTERN && !active))
          if (lane_tx_a[p] != '0) fail($sformatf("unused lane %0d sends %h", p, lane_tx_a[p]));
      end
    end
    if (wire_mode == LANE_PATTERN) begin
      wire_pattern(lane_tx_a);
    end else if (wire_mode == LANE_ALIGN || wire_mode == LANE_FLIT) begin
      kind = wire_classify(lane_tx_a);
      if (marker_wanted_at != 0 && cycle == marker_wanted_at) begin
        if (kind != WORD_MARKER)
          fail("tx_marker_notice_o was up, but no marker came before the next flit");
        marker_wanted_at = 0;
      end
      if (nak_wire_seq.size() != 0 && (tx_nak_hold_a || kind == WORD_MARKER || wire_after_marker))
        nak_obstructed = 1'b1;
      case (kind)
        WORD_MARKER: wire_marker(lane_tx_a);
        WORD_NAK: wire_nak(lane_tx_a);
        default: wire_data(lane_tx_a);
      endcase
      if (kind != WORD_NAK && tx_nak_sent_a) fail("tx_nak_sent_o without a nak word");
      if (tx_flit_launch_a && !(kind == WORD_DATA && wire_beat_start == cycle && wire_flit_start == cycle))
        fail("tx_flit_launch_o without a flit start on the wire");
      notice_check(kind);
    end
    if (wire_mode == LANE_OFF && mode_age > LaneTxLat + 1 && tx_flit_launch_a)
      fail("tx_flit_launch_o in off mode");

    // corruption of this cycle's words
    for (int p = 0; p < NumLanes; p++) begin
      if (wire_mode == LANE_PATTERN && prbs_errors[p] != 0 && lane_tx_a[p][31:16] != CodePattern &&
          pattern_pos[p] != PatternBlockWords && chance(
              20
          )) begin
        flips[p][rand32()%LaneW] = 1'b1;
        prbs_errors[p]--;
      end
    end
    if (kind == WORD_MARKER && wire_flit_started) begin
      for (int l = 0; l < int'(lanes_k); l++) begin
        if (chance(marker_corrupt_pct[tx_map[l]])) begin
          // the flit-mode bit is not part of a right marker, so it is left alone
          bit_index = rand32() % (LaneW - 1);
          flips[tx_map[l]][bit_index>=7?bit_index+1 : bit_index] = 1'b1;
          marker_injected[rx_lane(int'(tx_map[l]))]++;
          markers_corrupted++;
        end
      end
    end
    if (kind == WORD_NAK && chance(nak_corrupt_pct)) nak_corrupt();
    if (kind != WORD_DATA && wire_flit_started && lanes_k > 4 && flips[tx_map[lanes_k-1]] == '0 &&
        chance(
            word_flip_pct
        )) begin
      // a minority of lanes loses the control code
      flips[tx_map[lanes_k-1]][16+rand32()%16] = 1'b1;
      if (kind == WORD_MARKER) marker_injected[rx_lane(int'(tx_map[lanes_k-1]))]++;
      minority_corrupted++;
    end
    if (kind == WORD_MARKER && chance(flit_flip_pct)) flit_flip(lane_tx_a);
    if (kind == WORD_NAK) nak_expect(lane_tx_a);

    // align markers wrong on one or two lanes, at most two right markers in a row
    if (kind == WORD_MARKER && wire_mode == LANE_ALIGN && restart_left != 0) begin
      if (restart_skip != 0) begin
        restart_skip--;
      end else begin
        restart_corrupt();
        restart_left--;
        restart_last_at = cycle;
        restart_skip = restart_skip_random ? rand32() % (restart_skip_max + 1) : restart_skip_max;
      end
    end
  endfunction

  // Logical lane 0 carries another sequence with a right check byte. The other lanes hit get the same
  // double error or a single one. A minority, exactly half or a majority of the lanes is hit, either the
  // lowest lanes or lane 0 and others at random.
  function automatic void nak_corrupt();
    int unsigned                 hit;
    int unsigned                 position;
    logic        [MaxActive-1:0] chosen = '0;
    int unsigned                 lane;
    case (rand32() % 5)
      0: hit = lanes_k / 2;
      1: hit = lanes_k / 2 + 1 + rand32() % (lanes_k / 2);
      default: hit = 1 + rand32() % (lanes_k / 2 - 1);
    endcase
    if (chance(50)) begin
      for (int l = 0; l < int'(hit); l++) chosen[l] = 1'b1;
    end else begin
      chosen[0] = 1'b1;
      while ($countones(chosen) < hit) begin
        lane = 1 + rand32() % (lanes_k - 1);
        chosen[lane] = 1'b1;
      end
    end
    for (int l = 0; l < int'(lanes_k); l++) begin
      if (!chosen[l]) continue;
      position = rand32() % 8;
      flips[tx_map[l]][8+position] = 1'b1;
      if (l == 0 || chance(50)) flips[tx_map[l]][position] = 1'b1;
    end
    naks_corrupted++;
  endfunction

  // The receiver must take the sequence that more than half of the active lanes carry with a right check
  // byte, and ignore the word when there is none.
  function automatic void nak_expect(input lanes_t words);
    ctrl_word_t             word;
    ctrl_word_t             other;
    int unsigned            same;
    bit                     found = 1'b0;
    logic        [SeqW-1:0] taken;
    for (int l = 0; l < int'(lanes_k); l++) begin
      word = words[tx_map[l]] ^ flips[tx_map[l]];
      if (word.code != CodeNak || word.check != ~word.field) continue;
      same = 0;
      for (int m = 0; m < int'(lanes_k); m++) begin
        other = words[tx_map[m]] ^ flips[tx_map[m]];
        if (other.code == CodeNak && other.check == ~other.field && other.field == word.field)
          same++;
      end
      if (2 * same > lanes_k) begin
        found = 1'b1;
        taken = word.field;
      end
    end
    if (!found) begin
      void'(nak_rx_seq.pop_back());
      void'(nak_rx_at.pop_back());
      naks_ignored++;
    end else begin
      nak_rx_seq[$] = taken;
    end
  endfunction

  // Flips the flit-mode bit of markers on logical lane 0 and some more lanes, while more than half of the
  // lanes still carry the marker code with the bit as sent.
  function automatic void flit_flip(input lanes_t words);
    ctrl_word_t  word;
    int unsigned kept = 0;
    logic        sent_bit = words[tx_map[0]][7];
    for (int l = 0; l < int'(lanes_k); l++) begin
      word = words[tx_map[l]] ^ flips[tx_map[l]];
      if (word.code == CodeMarker && word.check[7] == sent_bit) kept++;
    end
    for (int l = 0; l < int'(lanes_k); l++) begin
      if (2 * (kept - 1) <= lanes_k) break;
      if (l != 0 && !chance(50)) continue;
      word = words[tx_map[l]] ^ flips[tx_map[l]];
      if (word.code != CodeMarker || word.check[7] != sent_bit) continue;
      flips[tx_map[l]][7] = 1'b1;
      kept--;
      flit_bits_flipped++;
    end
  endfunction

  function automatic void restart_corrupt();
    int unsigned hit = 1;
    int unsigned p;
    if (restart_lane_count == 2) hit = 1 + rand32() % 3;
    for (int i = 0; i < int'(restart_lane_count); i++) begin
      if (!hit[i]) continue;
      p = int'(tx_map[restart_lane[i]]);
      case (restart_any_field ? rand32() % 3 : 0)
        0: flips[p][6:0] = 7'(1 + rand32() % 127);
        1: flips[p][15:8] = 8'(1 + rand32() % 255);
        default: do flips[p] = rand32(); while (flips[p] == '0);
      endcase
      restart_words++;
    end
    restart_corrupted++;
  endfunction

  // LINK MODEL
  // Delays each sending lane by its skew in UI, swaps lanes when reversed and puts noise on dead lanes.
  logic [NumLanes-1:0][HistW-1:0] history;

  task automatic link_step();
    int unsigned             q;
    logic        [LaneW-1:0] word;
    for (int p = 0; p < NumLanes; p++) begin
      q = rx_lane(p);
      word = dead[p] ? rand32() : lane_tx_a[p] ^ flips[p];
      history[p] = {word, history[p][HistW-1:LaneW]};
      lane_rx_b[q] <= history[p][HistW-LaneW-skew[p]+:LaneW];
    end
  endtask

  // RECEIVE CHECK
  bit              rx_check_on;  // instance B locked in this phase
  bit              stop_watch;  // check B through its drain as well
  bit              link_gone;  // A's lanes or B's flit states have ended
  bit              a_stopped;
  longint unsigned zero_at;  // first cycle of zero on every lane of A after it stopped
  bit              flit_mode_last;

  // Once A stops, its lanes still send the words in their pipeline, which may hold beats that were never
  // handed over. Those beats are cut and may arrive, but nothing made of A's zero words.
  function automatic bit spill_beat();
    if (!link_gone || !a_stopped) return 1'b0;
    return zero_at == 0 || cycle <= zero_at + 64'(lane_delay) + 64'(arrive_to_beat) + 4;
  endfunction
  bit              rx_flit_seen;
  longint unsigned arrive_at                                       [$];
  longint unsigned launch_at                                       [$];

  function automatic void receive_step();
    int nak_inside;
    bit mode_before = flit_mode_last;
    flit_mode_last = rx_flit_mode_b;
    if (rst_ni && (mode_b != LANE_OFF || stop_watch)) begin
      if (tx_flit_launch_a) launch_at.push_back(cycle);
      if (rx_locked_b && (mode_b == LANE_ALIGN || mode_b == LANE_FLIT)) rx_check_on = 1'b1;
      if (rx_check_on && !rx_locked_b && !link_gone)
        fail("rx_locked_o dropped while the lanes were steady");
      if (rx_flit_mode_b) rx_flit_seen = 1'b1;
      if (rx_flit_mode_b && mode_a == LANE_ALIGN)
        fail("rx_flit_mode_o while the peer sends align markers");
      if (rx_flit_seen && !rx_flit_mode_b && !link_gone) fail("rx_flit_mode_o dropped in flit mode");

      if (rx_flit_arrive_b) begin
        if (launch_at.size() == 0) begin
          fail("rx_flit_arrive_o with no flit launched");
        end else begin
          if (lane_delay < 0) lane_delay = int'(cycle - launch_at[0]);
          else if (lane_delay != int'(cycle - launch_at[0]))
            fail($sformatf(
                 "flit launch to arrival %0d cycles, earlier %0d", cycle - launch_at[0], lane_delay
                 ));
          void'(launch_at.pop_front());
        end
        arrive_at.push_back(cycle);
        flits_arrived++;
      end

      if (rx_beat_valid_b) begin
        // at the end of flit mode the last beat leaves in the cycle the mode falls
        if (!rx_flit_mode_b && !(link_gone && mode_before)) fail("beat before rx_flit_mode_o");
        if (rx_expect_beat.size() == 0) begin
          if (!spill_beat()) fail("beat received with none sent");
        end else begin
          if (rx_beat_b != rx_expect_beat[0])
            fail($sformatf(
                 "beat %0d received wrong (accepted in cycle %0d)", beats_received, rx_expect_at[0]
                 ));
          if (rx_beat_sof_b != rx_expect_sof[0])
            fail($sformatf("beat %0d has rx_beat_sof_o %b", beats_received, rx_beat_sof_b));
          if (int'(cycle - rx_expect_at[0]) < beat_lat_min)
            beat_lat_min = int'(cycle - rx_expect_at[0]);
          if (int'(cycle - rx_expect_at[0]) > beat_lat_max)
            beat_lat_max = int'(cycle - rx_expect_at[0]);
          void'(rx_expect_beat.pop_front());
          void'(rx_expect_sof.pop_front());
          void'(rx_expect_at.pop_front());
        end
        if (rx_beat_sof_b) begin
          if (arrive_at.size() == 0) begin
            fail("flit start received without rx_flit_arrive_o");
          end else begin
            // fixed offset, plus one cycle per nak word inside the flit's first beat
            nak_inside = flit_nak_inside.size() != 0 ? flit_nak_inside[0] : 0;
            if (arrive_to_beat < 0) arrive_to_beat = int'(cycle - arrive_at[0]) - nak_inside;
            if (arrive_to_beat + nak_inside != int'(cycle - arrive_at[0]))
              fail($sformatf(
                   "flit arrival to first beat %0d cycles, expected %0d (nak words inside beat 0: %0d)",
                   cycle - arrive_at[0],
                   arrive_to_beat + nak_inside,
                   nak_inside
                   ));
            void'(arrive_at.pop_front());
            if (flit_nak_inside.size() != 0) void'(flit_nak_inside.pop_front());
          end
        end
        beats_received++;
      end

      if (rx_nak_valid_b) begin
        if (nak_rx_seq.size() == 0) begin
          fail($sformatf("rx_nak_valid_o with sequence %0d and no nak sent", rx_nak_seq_b));
        end else begin
          if (rx_nak_seq_b != nak_rx_seq[0])
            fail($sformatf("rx_nak_seq_o %0d, sent %0d", rx_nak_seq_b, nak_rx_seq[0]));
          if (nak_rx_delay < 0) nak_rx_delay = int'(cycle - nak_rx_at[0]);
          else if (nak_rx_delay != int'(cycle - nak_rx_at[0]))
            fail($sformatf(
                 "nak word to rx_nak_valid_o %0d cycles, earlier %0d",
                 cycle - nak_rx_at[0],
                 nak_rx_delay
                 ));
          void'(nak_rx_seq.pop_front());
          void'(nak_rx_at.pop_front());
          naks_received++;
        end
      end

      for (int q = 0; q < NumLanes; q++) begin
        if (!rx_marker_err_b[q] || !rx_check_on) continue;
        marker_reported[q]++;
        if (loss_expected) continue;
        if (marker_reported[q] > marker_injected[q])
          fail($sformatf(
               "rx_marker_err_o[%0d] without a bad marker on that lane (mode %s, dead %b, reversed %b)",
               q,
               mode_b.name(),
               dead,
               rx_reverse
               ));
      end
      if (a_stopped && zero_at == 0 && lane_tx_a == '0) zero_at = cycle;
    end
  endfunction

  // no window of three markers is right on every lane before the corruption ends
  function automatic void restart_step();
    if (!restart_watch || !rst_ni || mode_b != LANE_ALIGN || restart_lock_at != 0 || !rx_locked_b)
      return;
    restart_lock_at = cycle;
    if (restart_left != 0)
      fail($sformatf(
           "rx_locked_o with %0d wrong markers still to come, %0d sent",
           restart_left,
           restart_corrupted
           ));
    else if (cycle <= restart_last_at + 3 * AlignGap)
      fail($sformatf(
           "rx_locked_o %0d cycles after the last wrong marker, three right markers take %0d",
           cycle - restart_last_at,
           3 * AlignGap
           ));
  endfunction

  // every step in a fixed order, so that no check races another

  always @(posedge clk_i) begin
    if (!rst_ni) reset_edges++;
    source_step();
    nak_step();
    decode_step();
    link_step();
    receive_step();
    restart_step();
    cycle <= cycle + 1;
  end

  // TEST STEPS
  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic set_maps(input width_e new_width, input logic reverse);
    int unsigned l = 0;
    width <= new_width;
    lanes_k = width_lanes(new_width);
    tx_map <= '0;
    rx_map <= '0;
    for (int p = 0; p < NumLanes; p++) begin
      if (!dead[p] && l < lanes_k) begin
        tx_map[l] <= LaneIdxW'(p);
        rx_map[l] <= LaneIdxW'(p);
        l++;
      end
    end
    if (l < lanes_k) fail("too few good lanes for the width");
    rx_reverse <= reverse;
  endtask

  function automatic void random_skew(input int unsigned low, input int unsigned high);
    for (int p = 0; p < NumLanes; p++) skew[p] = low + rand32() % (high - low + 1);
  endfunction

  function automatic logic [NumLanes-1:0] random_dead(input int unsigned count);
    logic [NumLanes-1:0] result = '0;
    while ($countones(result) < count) result[rand32()%NumLanes] = 1'b1;
    return result;
  endfunction

  function automatic void clear_phase();
    tx_expect_beat.delete();
    tx_expect_sof.delete();
    tx_expect_at.delete();
    rx_expect_beat.delete();
    rx_expect_sof.delete();
    rx_expect_at.delete();
    nak_wire_seq.delete();
    nak_wire_req.delete();
    nak_rx_seq.delete();
    nak_rx_at.delete();
    arrive_at.delete();
    flit_nak_inside.delete();
    launch_at.delete();
    rx_check_on = 1'b0;
    rx_flit_seen = 1'b0;
    lane_delay = -1;
    arrive_to_beat = -1;
    nak_rx_delay = -1;
    for (int q = 0; q < NumLanes; q++) begin
      marker_injected[q] = 0;
      marker_reported[q] = 0;
    end
  endfunction

  // one training pass: off, align until locked, then flits for the given cycles
  task automatic link_phase(input width_e new_width, input logic reverse,
                            input int unsigned flit_cycles, output int unsigned lock_cycles,
                            input bit reset_first = 1'b0);
    longint unsigned start;
    longint unsigned received_before;
    source_on = 1'b0;
    mode_a <= LANE_OFF;
    mode_b <= LANE_OFF;
    if (reset_first) begin
      // both instances reset under traffic, and markers start in the first cycle after release
      rst_ni <= 1'b0;
      run(6);
      clear_phase();
      set_maps(new_width, reverse);
      run(1);
      rst_ni <= 1'b1;
    end else begin
      run(8);
      clear_phase();
      set_maps(new_width, reverse);
      run(8);
    end
    mode_a <= LANE_ALIGN;
    mode_b <= LANE_ALIGN;
    start = cycle;
    while (!rx_locked_b && cycle - start < 64'(lock_limit)) @(posedge clk_i);
    lock_cycles = int'(cycle - start);
    if (!rx_locked_b) begin
      fail($sformatf("watchdog: no rx_locked_o after %0d cycles of markers", lock_limit));
      return;
    end
    run(100);
    mode_b <= LANE_FLIT;
    source_on = 1'b1;
    run(1);
    mode_a <= LANE_FLIT;
    received_before = beats_received;
    run(flit_cycles);
    hold_pct = 0;
    nak_pct  = 0;
    run(64);
    // everything older than the pipeline has arrived
    if (rx_expect_at.size() != 0 && cycle - rx_expect_at[0] > 64)
      fail($sformatf("beat accepted in cycle %0d never arrived", rx_expect_at[0]));
    if (beats_received - received_before < longint'(flit_cycles) / 2 * longint'(lanes_k) / 16)
      fail($sformatf(
           "only %0d beats arrived in %0d cycles", beats_received - received_before, flit_cycles));
    if (nak_wire_seq.size() != 0)
      fail($sformatf("nak requested in cycle %0d never sent", nak_wire_req[0]));
    if (nak_rx_seq.size() != 0 && cycle - nak_rx_at[0] > 64)
      fail("nak word never reported by the receiver");
    for (int q = 0; q < NumLanes; q++)
      if (marker_reported[q] != marker_injected[q])
        fail($sformatf(
             "lane %0d reported %0d marker errors, %0d bad markers sent",
             q,
             marker_reported[q],
             marker_injected[q]
             ));
  endtask

  function automatic string link_figures(input int unsigned lock_cycles);
    string nak_latency = (naks_sent == 0) ? "none" : $sformatf(
        "%0d..%0d", nak_lat_min, nak_lat_max
    );
    return $sformatf(
        {
          "lock=%0d beats=%0d flits=%0d markers=%0d naks=%0d/%0d/%0d nak_latency=%s ",
          "lane_delay=%0d beat_latency=%0d..%0d notice_lead=%0d marker_gap=%0d plain_gap=%0d/%0d"
        },
        lock_cycles,
        beats_received,
        flits_arrived,
        markers_seen,
        naks_requested,
        naks_sent,
        naks_received,
        nak_latency,
        lane_delay,
        beat_lat_min,
        beat_lat_max,
        notice_lead_min,
        marker_gap_min,
        plain_gap_max,
        am_interval
    );
  endfunction

  // TESTS
  task automatic test_pattern(output string figures);
    int unsigned                noisy;
    int unsigned                marginal;
    logic        [NumLanes-1:0] expect_good;
    dead = random_dead(1);
    random_skew(0, MaxSkew);
    rx_reverse <= 1'b1;
    pattern_err_max <= 8'd3;
    do noisy = rand32() % NumLanes; while (dead[noisy]);
    do marginal = rand32() % NumLanes; while (dead[marginal] || marginal == noisy);
    mode_a <= LANE_PATTERN;
    mode_b <= LANE_PATTERN;
    run(400);
    pattern_clear <= 1'b1;
    run(1);
    pattern_clear <= 1'b0;
    // errors start well after the clear, whatever the receive pipeline depth
    run(50);
    // three wrong words are allowed, four are not
    prbs_errors[marginal] = 3;
    prbs_errors[noisy] = 4;
    run(1200);
    if (prbs_errors[marginal] != 0 || prbs_errors[noisy] != 0) fail("bit errors not all injected");
    expect_good = '0;
    for (int p = 0; p < NumLanes; p++)
      if (!dead[p] && p != int'(noisy)) expect_good[NumLanes-1-p] = 1'b1;
    if (rx_pattern_good_b != expect_good)
      fail($sformatf(
           "rx_pattern_good_o %b, expected %b (dead %b, 4 bad words on TX lane %0d, 3 on TX lane %0d)",
           rx_pattern_good_b,
           expect_good,
           dead,
           noisy,
           marginal
           ));
    for (int q = 0; q < NumLanes; q++)
      if (expect_good[q] && int'(rx_pattern_lane_b[q]) != NumLanes - 1 - q)
        fail($sformatf(
             "RX lane %0d hears lane %0d, expected %0d", q, rx_pattern_lane_b[q], NumLanes - 1 - q
             ));
    // a new clear forgets old errors
    pattern_clear <= 1'b1;
    run(1);
    pattern_clear <= 1'b0;
    run(400);
    expect_good[NumLanes-1-noisy] = 1'b1;
    if (rx_pattern_good_b != expect_good)
      fail($sformatf(
           "after a clear rx_pattern_good_o %b, expected %b", rx_pattern_good_b, expect_good));
    figures = $sformatf("dead=%b noisy=%0d marginal=%0d good=%b", dead, noisy, marginal,
                        rx_pattern_good_b);
  endtask

  task automatic test_link(input width_e new_width, input logic reverse,
                           input int unsigned dead_count, output string figures);
    int unsigned lock_cycles;
    dead = random_dead(dead_count);
    random_skew(0, MaxSkew);
    am_interval <= 16'(100 + rand32() % 200);
    nak_pct  = 2;
    hold_pct = 3;
    link_phase(new_width, reverse, 16000, lock_cycles);
    figures = {$sformatf("dead=%b ", dead), link_figures(lock_cycles)};
  endtask

  task automatic test_skew(output string figures);
    int unsigned lock_cycles[3];
    dead = '0;
    am_interval <= 16'd128;
    nak_pct = 1;
    // alternate ends of the range, one late lane, every lane late
    for (int p = 0; p < NumLanes; p++) skew[p] = (p % 2 == 1) ? MaxSkew : 0;
    link_phase(WIDTH_X16, 1'b0, 4000, lock_cycles[0]);
    for (int p = 0; p < NumLanes; p++) skew[p] = 0;
    skew[rand32()%NumLanes] = MaxSkew;
    link_phase(WIDTH_X16, 1'b1, 4000, lock_cycles[1]);
    for (int p = 0; p < NumLanes; p++) skew[p] = MaxSkew - rand32() % 4;
    link_phase(WIDTH_X8, 1'b0, 4000, lock_cycles[2]);
    figures = $sformatf(
        "locks=%0d,%0d,%0d %s",
        lock_cycles[0],
        lock_cycles[1],
        lock_cycles[2],
        link_figures(
            lock_cycles[2]
        )
    );
  endtask

  // Lane-to-lane skew of seven whole words, so that the late lanes start in the last cycle the deskew
  // buffers allow whatever the bit offsets.
  task automatic test_skew_wide(output string figures);
    int unsigned lock_cycles[2];
    dead = '0;
    am_interval <= 16'd128;
    nak_pct = 1;
    for (int p = 0; p < NumLanes; p++) skew[p] = 0;
    skew[rand32()%NumLanes] = DeskewSkew;
    link_phase(WIDTH_X16, 1'b0, 4000, lock_cycles[0]);
    for (int p = 0; p < NumLanes; p++) skew[p] = (p % 2 == 0) ? DeskewSkew : 0;
    link_phase(WIDTH_X8, 1'b1, 4000, lock_cycles[1]);
    figures = $sformatf("locks=%0d,%0d %s", lock_cycles[0], lock_cycles[1], link_figures(lock_cycles[1]));
  endtask

  // Flit launch to arrival is a fixed base plus the whole cycles by which the latest active lane holds back
  // the last bit of a word, whatever the width, reversal, dead lanes and skew of the other lanes.
  task automatic test_delay(output string figures);
    int unsigned lock_cycles;
    int unsigned latest[12] = '{0, 1, 31, 32, 33, 63, 64, 65, 95, 96, 96, 32};
    width_e      widths[3] = '{WIDTH_X16, WIDTH_X8, WIDTH_X4};
    width_e      phase_width;
    logic        reverse;
    int unsigned active[$];
    int unsigned words;
    int          base;
    string       seen;
    base = -1;
    seen = "";
    am_interval <= 16'd128;
    foreach (latest[i]) begin
      phase_width = widths[i%3];
      reverse = 1'(rand32());
      dead = random_dead(rand32() % (NumLanes - width_lanes(phase_width) + 1));

      // the active lanes are the first good ones, as set_maps takes them
      active.delete();
      for (int p = 0; p < NumLanes; p++)
        if (!dead[p] && active.size() < width_lanes(phase_width)) active.push_back(p);
      random_skew(0, latest[i]);
      skew[active[rand32()%active.size()]] = latest[i];

      link_phase(phase_width, reverse, 2000, lock_cycles);
      words = (latest[i] + LaneW - 1) / LaneW;
      seen = {seen, $sformatf(" x%0d/%0d/%0dUI:%0d", width_lanes(phase_width), reverse, latest[i], lane_delay)};
      if (lane_delay < 0) begin
        fail($sformatf("no flit arrived at x%0d with a latest skew of %0d UI", width_lanes(phase_width),
                       latest[i]));
      end else if (base < 0) begin
        base = lane_delay - int'(words);
      end else if (lane_delay - int'(words) != base) begin
        fail($sformatf("launch to arrival %0d cycles at x%0d reversed %0b dead %b, latest skew %0d UI, expected %0d",
                       lane_delay, width_lanes(phase_width), reverse, dead, latest[i], base + int'(words)));
      end
    end
    figures = $sformatf("base=%0d delays%s", base, seen);
  endtask

  task automatic test_marker_err(output string figures);
    int unsigned lock_cycles;
    int unsigned bad_lane;
    dead = random_dead(1);
    random_skew(0, MaxSkew);
    am_interval <= 16'd64;
    do bad_lane = rand32() % NumLanes; while (dead[bad_lane]);
    marker_corrupt_pct[bad_lane] = 40;
    word_flip_pct = 10;
    link_phase(WIDTH_X16, 1'b1, 12000, lock_cycles);
    figures = $sformatf(
        "bad_lane=%0d corrupted=%0d minority=%0d reported=%0d %s",
        bad_lane,
        markers_corrupted,
        minority_corrupted,
        marker_reported[NumLanes-1-bad_lane],
        link_figures(
            lock_cycles
        )
    );
    if (markers_corrupted == 0) fail("no marker corrupted");
  endtask

  task automatic test_nak(output string figures);
    int unsigned lock_cycles;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    am_interval <= 16'd100;
    nak_pct = 25;
    hold_pct = 15;
    nak_corrupt_pct = 40;
    word_flip_pct = 20;
    link_phase(WIDTH_X8, 1'b1, 12000, lock_cycles);
    figures = $sformatf("corrupted=%0d ignored=%0d %s", naks_corrupted, naks_ignored,
                        link_figures(lock_cycles));
    if (naks_sent < 200) fail($sformatf("only %0d nak words sent", naks_sent));
    if (naks_ignored == 0 || naks_ignored == naks_corrupted)
      fail($sformatf("%0d of %0d corrupted nak words to be ignored", naks_ignored, naks_corrupted));
  endtask

  // Nak words and markers hit on logical lane 0 and other lanes, from a minority to every lane.
  task automatic test_vote(output string figures);
    int unsigned lock_cycles[2];
    am_interval <= 16'd64;
    nak_corrupt_pct = 50;
    flit_flip_pct = 50;
    word_flip_pct = 10;
    nak_pct = 25;
    hold_pct = 5;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    link_phase(WIDTH_X16, 1'b0, 8000, lock_cycles[0]);
    nak_pct = 25;
    hold_pct = 5;
    dead = random_dead(6);
    random_skew(0, MaxSkew);
    link_phase(WIDTH_X4, 1'b1, 8000, lock_cycles[1]);
    figures = $sformatf(
        "corrupted=%0d ignored=%0d flit_bits=%0d locks=%0d,%0d %s",
        naks_corrupted,
        naks_ignored,
        flit_bits_flipped,
        lock_cycles[0],
        lock_cycles[1],
        link_figures(
            lock_cycles[1]
        )
    );
    if (naks_ignored == 0 || naks_ignored == naks_corrupted)
      fail($sformatf("%0d of %0d corrupted nak words to be ignored", naks_ignored, naks_corrupted));
    if (flit_bits_flipped == 0) fail("no flit-mode bit flipped");
  endtask

  // B leaves the flit states long after A's last marker, and its marker interval is lowered while its
  // receive lanes still take A's flits.
  task automatic test_drain_interval(output string figures);
    int unsigned     lock_cycles;
    longint unsigned gap;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    am_interval <= 16'd4096;
    link_phase(WIDTH_X16, 1'b0, 2000, lock_cycles);
    stop_watch = 1'b1;
    link_gone  = 1'b1;
    mode_b <= LANE_OFF;
    run(10);
    gap = cycle - wire_marker_at;
    if (gap < 300) fail($sformatf("interval lowered %0d cycles after the last marker", gap));
    b_interval = 16'd128;
    run(30);
    source_on = 1'b0;
    mode_a <= LANE_OFF;
    a_stopped = 1'b1;
    zero_at   = 0;
    run(400);
    for (int q = 0; q < NumLanes; q++)
      if (marker_reported[q] != 0)
        fail($sformatf("%0d marker errors on lane %0d", marker_reported[q], q));
    stop_watch = 1'b0;
    link_gone = 1'b0;
    a_stopped = 1'b0;
    figures = $sformatf("marker_gap=%0d %s", gap, link_figures(lock_cycles));
  endtask

  task automatic test_relock(output string figures);
    int unsigned lock_cycles[3];
    am_interval <= 16'd200;
    nak_pct = 2;
    hold_pct = 3;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    link_phase(WIDTH_X16, 1'b0, 4000, lock_cycles[0]);
    dead = random_dead(5);
    random_skew(0, MaxSkew);
    nak_pct  = 2;
    hold_pct = 3;
    link_phase(WIDTH_X8, 1'b1, 4000, lock_cycles[1]);
    dead = random_dead(12);
    random_skew(0, MaxSkew);
    nak_pct  = 2;
    hold_pct = 3;
    link_phase(WIDTH_X4, 1'b0, 4000, lock_cycles[2]);
    figures = $sformatf(
        "locks=%0d,%0d,%0d %s",
        lock_cycles[0],
        lock_cycles[1],
        lock_cycles[2],
        link_figures(
            lock_cycles[2]
        )
    );
  endtask

  task automatic test_reset(output string figures);
    int unsigned lock_cycles[2];
    am_interval <= 16'd150;
    nak_pct = 2;
    hold_pct = 3;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    link_phase(WIDTH_X16, 1'b1, 3000, lock_cycles[0]);
    nak_pct = 2;
    hold_pct = 3;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    link_phase(WIDTH_X16, 1'b0, 3000, lock_cycles[1], 1'b1);
    figures =
        $sformatf("locks=%0d,%0d %s", lock_cycles[0], lock_cycles[1], link_figures(lock_cycles[1]));
  endtask

  task automatic test_marker_loss(output string figures);
    int unsigned                lock_cycles;
    int unsigned                reported_before[NumLanes];
    int unsigned                lost_min = '1;
    logic        [NumLanes-1:0] active_rx = '0;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    am_interval <= 16'd64;
    b_interval = 16'd64;
    link_phase(WIDTH_X16, 1'b1, 2000, lock_cycles);
    for (int l = 0; l < int'(lanes_k); l++) active_rx[rx_lane(int'(tx_map[l]))] = 1'b1;
    for (int q = 0; q < NumLanes; q++) reported_before[q] = marker_reported[q];
    // the sender stretches its interval to 1000 while the receiver still expects 64
    loss_expected = 1'b1;
    am_interval <= 16'd1000;
    run(3000);
    am_interval <= 16'd64;
    run(400);
    loss_expected = 1'b0;
    for (int q = 0; q < NumLanes; q++) begin
      if (active_rx[q] && marker_reported[q] == reported_before[q])
        fail($sformatf("no marker error on active RX lane %0d after 1000-cycle marker gaps", q));
      if (!active_rx[q] && marker_reported[q] != reported_before[q])
        fail($sformatf("marker error on unused RX lane %0d", q));
      if (active_rx[q] && marker_reported[q] - reported_before[q] < lost_min)
        lost_min = marker_reported[q] - reported_before[q];
      marker_injected[q] = marker_reported[q];
    end
    // steady again, with no further errors
    run(2000);
    for (int q = 0; q < NumLanes; q++)
      if (marker_reported[q] != marker_injected[q])
        fail($sformatf("marker errors on RX lane %0d after markers came back", q));
    figures = $sformatf("errors_per_lane_min=%0d %s", lost_min, link_figures(lock_cycles));
  endtask

  // A stops while B still takes flits, or B leaves the flit states first and A stops after a while. Beats
  // made of A's off words, or marker errors on them, fail the receive check.
  task automatic stop_phase(input width_e new_width, input bit b_first, input int unsigned a_more,
                            output int unsigned drain_beats, output int unsigned end_at);
    int unsigned     lock_cycles;
    longint unsigned received_at_stop;
    longint unsigned stop_at;
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    nak_pct  = 2;
    hold_pct = 3;
    link_phase(new_width, 1'b0, 2000, lock_cycles);
    stop_watch = 1'b1;
    received_at_stop = beats_received;
    if (b_first) begin
      link_gone = 1'b1;
      mode_b <= LANE_OFF;
      run(a_more);
    end
    nak_pct  = 0;
    hold_pct = 0;
    source_on = 1'b0;
    mode_a <= LANE_OFF;
    link_gone = 1'b1;
    a_stopped = 1'b1;
    zero_at = 0;
    stop_at = cycle;
    end_at = 0;
    while (cycle - stop_at < 400) begin
      @(posedge clk_i);
      if (end_at == 0 && !rx_flit_mode_b) end_at = int'(cycle - stop_at);
    end
    drain_beats = int'(beats_received - received_at_stop);
    if (!b_first) begin
      if (rx_flit_mode_b || rx_locked_b)
        fail($sformatf("B still in flit mode or locked 400 cycles after A stopped (%b, %b)", rx_flit_mode_b,
                       rx_locked_b));
      mode_b <= LANE_OFF;
      run(100);
    end else if (a_more < 48 && drain_beats == 0) begin
      fail($sformatf("no beat taken in the %0d cycles A sent after B left flits", a_more));
    end
    for (int q = 0; q < NumLanes; q++)
      if (marker_reported[q] != 0) fail($sformatf("%0d marker errors on lane %0d", marker_reported[q], q));
    stop_watch = 1'b0;
    link_gone  = 1'b0;
    a_stopped  = 1'b0;
  endtask

  task automatic test_peer_stop(output string figures);
    int unsigned beats[3];
    int unsigned end_at[3];
    am_interval <= 16'd64;
    stop_phase(WIDTH_X16, 1'b0, 0, beats[0], end_at[0]);
    stop_phase(WIDTH_X8, 1'b1, 8 + rand32() % 30, beats[1], end_at[1]);
    stop_phase(WIDTH_X4, 1'b1, 200, beats[2], end_at[2]);
    figures = $sformatf(
        "beats_after_stop=%0d,%0d,%0d flit_mode_end=%0d,%0d,%0d", beats[0], beats[1], beats[2], end_at[0],
        end_at[1], end_at[2]);
  endtask

  // one training with wrong align markers, given as lanes and corrupted fields
  task automatic restart_phase(input width_e new_width, input logic reverse,
                               input int unsigned lane_count, input bit any_field,
                               input bit skip_random, output int unsigned corrupted,
                               output int unsigned lock_after, output int unsigned lock_cycles);
    int unsigned lanes = width_lanes(new_width);
    restart_lane[0] = rand32() % lanes;
    do restart_lane[1] = rand32() % lanes; while (restart_lane[1] == restart_lane[0]);
    restart_lane_count = lane_count;
    restart_any_field = any_field;
    restart_skip_random = skip_random;
    restart_skip_max = skip_random ? 2 : 1;
    // the first two markers give the bit offsets
    restart_skip = 2;
    restart_left = 8 + rand32() % 5;
    restart_corrupted = 0;
    restart_lock_at = 0;
    restart_watch = 1'b1;
    nak_pct = 2;
    hold_pct = 3;
    link_phase(new_width, reverse, 3000, lock_cycles);
    restart_watch = 1'b0;
    corrupted = restart_corrupted;
    lock_after = 0;
    if (restart_left != 0) begin
      fail($sformatf("%0d align markers left uncorrupted", restart_left));
    end else if (restart_lock_at != 0) begin
      lock_after = int'(restart_lock_at - restart_last_at);
      if (lock_after > RestartLockMax)
        fail($sformatf(
             "rx_locked_o %0d cycles after the last wrong marker, limit %0d",
             lock_after,
             RestartLockMax
             ));
    end
  endtask

  task automatic test_lock_restart(output string figures);
    int unsigned corrupted  [3];
    int unsigned lock_after [3];
    int unsigned lock_cycles[3];
    lock_limit = 3000;
    am_interval <= 16'd128;
    // count field on one lane, every other marker
    dead = random_dead(1);
    random_skew(0, MaxSkew);
    restart_phase(WIDTH_X16, 1'b1, 1, 1'b0, 1'b0, corrupted[0], lock_after[0], lock_cycles[0]);
    // any field on two lanes, up to two right markers between wrong ones
    dead = random_dead(2);
    random_skew(0, MaxSkew);
    restart_phase(WIDTH_X16, 1'b0, 2, 1'b1, 1'b1, corrupted[1], lock_after[1], lock_cycles[1]);
    dead = random_dead(4);
    random_skew(0, MaxSkew);
    restart_phase(WIDTH_X8, 1'b1, 2, 1'b1, 1'b1, corrupted[2], lock_after[2], lock_cycles[2]);
    figures = $sformatf(
        "corrupted=%0d,%0d,%0d lane_words=%0d lock_after=%0d,%0d,%0d %s",
        corrupted[0],
        corrupted[1],
        corrupted[2],
        restart_words,
        lock_after[0],
        lock_after[1],
        lock_after[2],
        link_figures(
            lock_cycles[2]
        )
    );
  endtask

  // MAIN
  string test_name;

  initial begin
    string       figures;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "x16";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    no_naks = $test$plusargs("no_naks");
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    errors = 0;
    cycle = 0;
    source_on = 1'b0;
    nak_pct = 0;
    hold_pct = 0;
    nak_corrupt_pct = 0;
    flit_flip_pct = 0;
    word_flip_pct = 0;
    loss_expected = 1'b0;
    restart_left = 0;
    restart_watch = 1'b0;
    stop_watch = 1'b0;
    link_gone = 1'b0;
    a_stopped = 1'b0;
    zero_at = 0;
    flit_mode_last = 1'b0;
    restart_words = 0;
    restart_last_at = 0;
    restart_lock_at = 0;
    b_interval = '0;
    dead = '0;
    lanes_k = 16;
    hold_history = '0;
    reset_edges = 0;
    mode_age = 0;
    nak_obstructed = 1'b0;
    beats_sent = 0;
    beats_received = 0;
    flits_launched = 0;
    flits_arrived = 0;
    markers_seen = 0;
    naks_requested = 0;
    naks_sent = 0;
    naks_received = 0;
    naks_corrupted = 0;
    naks_ignored = 0;
    flit_bits_flipped = 0;
    markers_corrupted = 0;
    minority_corrupted = 0;
    nak_lat_min = '1;
    nak_lat_max = 0;
    notice_lead_min = '1;
    marker_gap_min = 1 << 30;
    plain_gap_max = 0;
    beat_lat_min = '1;
    beat_lat_max = 0;
    wire_mode = LANE_OFF;
    for (int p = 0; p < NumLanes; p++) begin
      skew[p] = 0;
      marker_corrupt_pct[p] = 0;
      prbs_errors[p] = 0;
      history[p] = '0;
    end
    clear_phase();
    wire_restart();

    rst_ni = 1'b0;
    mode_a = LANE_OFF;
    mode_b = LANE_OFF;
    width = WIDTH_X16;
    tx_map = '0;
    rx_map = '0;
    rx_reverse = 1'b0;
    am_interval = 16'd256;
    pattern_err_max = 8'd0;
    pattern_clear = 1'b0;
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    run(4);

    case (test_name)
      "pattern": test_pattern(figures);
      "x16": test_link(WIDTH_X16, 1'b0, 2, figures);
      "x8": test_link(WIDTH_X8, 1'b1, 3, figures);
      "x4": test_link(WIDTH_X4, 1'b1, 6, figures);
      "skew": test_skew(figures);
      "skew_wide": test_skew_wide(figures);
      "marker_err": test_marker_err(figures);
      "nak": test_nak(figures);
      "vote": test_vote(figures);
      "drain_interval": test_drain_interval(figures);
      "relock": test_relock(figures);
      "reset": test_reset(figures);
      "marker_loss": test_marker_loss(figures);
      "lock_restart": test_lock_restart(figures);
      "peer_stop": test_peer_stop(figures);
      "delay": test_delay(figures);
      default: begin
        fail($sformatf("unknown test %s", test_name));
        figures = "";
      end
    endcase
    if (errors == 0)
      $display("PASS lane_%s seed=%0d cycles=%0d %s", test_name, seed, cycle, figures);
    else
      $display(
          "FAIL lane_%s seed=%0d cycles=%0d errors=%0d first: %s",
          test_name,
          seed,
          cycle,
          errors,
          first_error
      );
    $finish;
  end

  // cycle watchdog
  initial begin
    #(2 * 400_000);
    $display("FAIL lane_%s watchdog: 400000 cycles", test_name);
    $finish;
  end

endmodule
