module ag_tb_phy
  import ag_pkg::*;
  import ag_tb_pkg::*;
(
  input  logic                           clk_i,
  input  logic [NumLanes-1:0][LaneW-1:0] a_lane_tx_i,
  output logic [NumLanes-1:0][LaneW-1:0] a_lane_rx_o,
  input  logic [NumLanes-1:0][LaneW-1:0] b_lane_tx_i,
  output logic [NumLanes-1:0][LaneW-1:0] b_lane_rx_o,

  input  logic                           a_sb_tx_valid_i,
  output logic                           a_sb_tx_ready_o,
  input  logic [SbW-1:0]                 a_sb_tx_data_i,
  output logic                           a_sb_rx_valid_o,
  output logic [SbW-1:0]                 a_sb_rx_data_o,
  input  logic                           b_sb_tx_valid_i,
  output logic                           b_sb_tx_ready_o,
  input  logic [SbW-1:0]                 b_sb_tx_data_i,
  output logic                           b_sb_rx_valid_o,
  output logic [SbW-1:0]                 b_sb_rx_data_o
);

  localparam int unsigned MaxSkew = 96;
  localparam int unsigned MaxDelay = 64;

  // CONFIGURATION, per direction, lanes by sending physical lane
  int unsigned skew[NumDirs][NumLanes];    // UI
  int unsigned wire_delay[NumDirs];        // cycles, 1 to MaxDelay
  bit dead[NumDirs][NumLanes];
  bit reverse[NumDirs];
  int unsigned error_ppm[NumDirs][NumLanes];  // bit errors per million bits
  int unsigned sb_delay[NumDirs];          // cycles
  int unsigned sb_drop_ppm[NumDirs];
  logic [3:0] sb_drop_op[NumDirs];         // opcode to drop, SB_NONE for none
  int sb_drop_left[NumDirs];               // messages of sb_drop_op still to drop, -1 for all

  bit sb_active;                           // off until the dies have left random state
  localparam int unsigned SbColdBit = 43;  // cold flag of a link-up message, payload bit 35
  localparam int unsigned SbExpectedLsb = 35;  // expected sequence of a link-up message, payload bits 34:27

  // FIGURES
  longint unsigned bit_errors[NumDirs];
  int unsigned sb_sent[NumDirs];
  int unsigned sb_dropped[NumDirs];
  int unsigned sb_dropped_op[NumDirs][16];
  int unsigned sb_crc_bad[NumDirs];
  int unsigned sb_seen_op[NumDirs][16];

  longint unsigned now;

  initial begin
    now = 0;
    sb_active = 0;
    tb_cold_linkups = 0;
    for (int d = 0; d < NumDirs; d++) begin
      tb_linkup_held[d] = 0;
      tb_linkup_expected[d] = '0;
    end
    for (int d = 0; d < NumDirs; d++) begin
      wire_delay[d] = 1;
      reverse[d] = 0;
      sb_delay[d] = 8;
      sb_drop_ppm[d] = 0;
      sb_drop_op[d] = SB_NONE;
      sb_drop_left[d] = 0;
      bit_errors[d] = 0;
      sb_sent[d] = 0;
      sb_dropped[d] = 0;
      sb_crc_bad[d] = 0;
      for (int o = 0; o < 16; o++) begin
        sb_dropped_op[d][o] = 0;
        sb_seen_op[d][o] = 0;
      end
      for (int p = 0; p < NumLanes; p++) begin
        skew[d][p] = 0;
        dead[d][p] = 0;
        error_ppm[d][p] = 0;
      end
    end
  end

  // LANES
  logic [LaneW-1:0] history[NumDirs][NumLanes][4];
  logic [LaneW-1:0] line[NumDirs][NumLanes][MaxDelay];
  int unsigned line_ptr;
  logic [NumLanes-1:0][LaneW-1:0] rx_word[NumDirs];

  function automatic logic [LaneW-1:0] skewed(input int unsigned dir, input int unsigned lane);
    logic [4*LaneW-1:0] serial;
    int unsigned shift;
    serial = {history[dir][lane][0], history[dir][lane][1], history[dir][lane][2], history[dir][lane][3]};
    shift = (skew[dir][lane] > MaxSkew) ? MaxSkew : skew[dir][lane];
    return serial[3*LaneW-shift+:LaneW];
  endfunction

  always @(posedge clk_i) begin
    logic [LaneW-1:0] word;
    int unsigned delay;
    int unsigned src;
    logic [NumLanes-1:0][LaneW-1:0] tx_word;
    now++;
    for (int d = 0; d < NumDirs; d++) begin
      tx_word = (d == 0) ? a_lane_tx_i : b_lane_tx_i;
      word_serial[d] = -1;
      tx_word = inject_flit_error(d, tx_word);
      tx_word = inject_marker(d, tx_word);
      tx_word = flip_control(d, tx_word);
      for (int j = 3; j > 0; j--) begin
        hist_serial[d][j] = hist_serial[d][j-1];
        hist_lanes[d][j]  = hist_lanes[d][j-1];
        hist_marker[d][j] = hist_marker[d][j-1];
      end
      hist_serial[d][0] = word_serial[d];
      hist_lanes[d][0]  = trk_lanes[d];
      hist_marker[d][0] = word_marker[d];
      delay = (wire_delay[d] < 1) ? 1 : ((wire_delay[d] > MaxDelay - 1) ? MaxDelay - 1 : wire_delay[d]);
      for (int p = 0; p < NumLanes; p++) begin
        history[d][p][3] = history[d][p][2];
        history[d][p][2] = history[d][p][1];
        history[d][p][1] = history[d][p][0];
        history[d][p][0] = tx_word[p];
        word = skewed(d, p);
        // Every bit takes its own draw. Verilator merges the unrolled copies of an if on $urandom into one
        // draw when nothing lies between them, which flipped whole words before note_bit_error was called here.
        if (error_ppm[d][p] != 0 && errors_allowed(d)) begin
          for (int i = 0; i < LaneW; i++) begin
            if ($urandom % 1000000 < error_ppm[d][p]) begin
              word[i] = !word[i];
              bit_errors[d]++;
              note_bit_error(d, p, i);
            end
          end
        end
        if (dead[d][p]) word = '0;
        line[d][p][line_ptr] = word;
      end
      for (int q = 0; q < NumLanes; q++) begin
        src = reverse[d] ? NumLanes - 1 - q : q;
        rx_word[d][q] = line[d][src][(line_ptr+MaxDelay-delay+1)%MaxDelay];
      end
    end
    line_ptr = (line_ptr + 1) % MaxDelay;
    b_lane_rx_o <= rx_word[0];
    a_lane_rx_o <= rx_word[1];
  end

  initial begin
    line_ptr = 0;
    for (int d = 0; d < NumDirs; d++)
      for (int p = 0; p < NumLanes; p++) begin
        for (int i = 0; i < 4; i++) history[d][p][i] = '0;
        for (int i = 0; i < MaxDelay; i++) line[d][p][i] = '0;
      end
    a_lane_rx_o = '0;
    b_lane_rx_o = '0;
  end

  // LONGEST WIRE
  // Sets both directions to a common delay of `cycles` with the drawn skews on top. The least skewed of the
  // first `lanes` lanes is set to no skew, so that the least delayed lane delivers each word exactly `cycles`
  // after it left lane_tx_o. Returns the common delay.
  function automatic int unsigned longest_wire(input int unsigned cycles, input int unsigned lanes);
    int unsigned least;
    for (int d = 0; d < NumDirs; d++) begin
      least = 0;
      for (int p = 1; p < NumLanes; p++) if (p < lanes && skew[d][p] < skew[d][least]) least = p;
      skew[d][least] = 0;
      wire_delay[d] = cycles;
    end
    return cycles;
  endfunction

  // lane_tx_o to lane_rx_i of a whole word on the least or most delayed of the first `lanes` lanes. A skew of
  // s UI holds back the last bit of a word by ceil(s / 32) cycles.
  function automatic int unsigned arrival(input int unsigned dir, input int unsigned lanes, input bit latest);
    int unsigned late;
    int unsigned words;
    late = latest ? 0 : MaxSkew;
    for (int p = 0; p < NumLanes; p++) begin
      words = (skew[dir][p] + LaneW - 1) / LaneW;
      if (p < lanes && (latest ? words > late : words < late)) late = words;
    end
    return wire_delay[dir] + late;
  endfunction

  // SIDEBAND
  logic [SbW-1:0] sb_msg[NumDirs][$];
  longint unsigned sb_due[NumDirs][$];

  // The wire monitors take the peer's expected sequence from the last link-up message handed to a die. Every
  // copy sent in one training carries the same sequence, because the die sends no payload flit before it has
  // linked up and committed.
  function automatic void note_linkup(input int unsigned die, input logic [SbW-1:0] msg);
    if (msg[63:60] != SB_LINKUP) return;
    tb_linkup_held[die] = 1;
    tb_linkup_expected[die] = msg[SbExpectedLsb+:8];
  endfunction

  assign a_sb_tx_ready_o = 1'b1;
  assign b_sb_tx_ready_o = 1'b1;

  always @(posedge clk_i) begin
    logic valid;
    logic [SbW-1:0] data;
    logic [3:0] op;
    bit drop;
    for (int d = 0; d < NumDirs; d++) begin
      valid = (d == 0) ? a_sb_tx_valid_i : b_sb_tx_valid_i;
      data = (d == 0) ? a_sb_tx_data_i : b_sb_tx_data_i;
      if (sb_active && valid === 1'b1) begin
        op = data[63:60];
        sb_sent[d]++;
        if (op == SB_LINKUP && data[SbColdBit]) tb_cold_linkups++;
        sb_seen_op[d][op]++;
        if (sb_crc8(data) !== data[7:0]) begin
          sb_crc_bad[d]++;
          tb_error($sformatf("sideband %s: message %016h carries CRC-8 %02h, expected %02h", dir_name(d), data,
                             data[7:0], sb_crc8(data)));
        end
        drop = 0;
        if (sb_drop_ppm[d] != 0 && $urandom % 1000000 < sb_drop_ppm[d]) drop = 1;
        if (sb_drop_op[d] != SB_NONE && op == sb_drop_op[d] && sb_drop_left[d] != 0) begin
          drop = 1;
          if (sb_drop_left[d] > 0) sb_drop_left[d]--;
        end
        if (drop) begin
          sb_dropped[d]++;
          sb_dropped_op[d][op]++;
        end else begin
          sb_msg[d].push_back(data);
          sb_due[d].push_back(now + longint'(sb_delay[d]));
        end
      end
    end

    a_sb_rx_valid_o <= 1'b0;
    b_sb_rx_valid_o <= 1'b0;
    if (sb_msg[1].size() != 0 && sb_due[1][0] <= now) begin
      data = sb_msg[1].pop_front();
      note_linkup(0, data);
      a_sb_rx_valid_o <= 1'b1;
      a_sb_rx_data_o  <= data;
      void'(sb_due[1].pop_front());
    end
    if (sb_msg[0].size() != 0 && sb_due[0][0] <= now) begin
      data = sb_msg[0].pop_front();
      note_linkup(1, data);
      b_sb_rx_valid_o <= 1'b1;
      b_sb_rx_data_o  <= data;
      void'(sb_due[0].pop_front());
    end
  end

  initial begin
    a_sb_rx_valid_o = 1'b0;
    b_sb_rx_valid_o = 1'b0;
    a_sb_rx_data_o = '0;
    b_sb_rx_data_o = '0;
  end

  // FLIT ERROR INJECTION
  // Flits are found on the sending side from the marker, nak and header words, and one bit of a chosen
  // flit is flipped before the skew stage, so acks, naks and credit returns in its header are lost with it.
  int unsigned flit_error_every[NumDirs];  // one flit in N at random among flit_error_kinds, 0 for none
  bit flit_error_kinds[NumDirs][3];        // flit kinds the random draw may hit
  int target_kind[NumDirs];                // next flits of this kind, -1 for none
  int target_seq[NumDirs];                 // payload flits only: this sequence, -1 for any
  bit target_credit[NumDirs];              // payload flits only: with a credit return in the header
  int target_credit_class[NumDirs];        // that credit class, -1 for any
  int target_op[NumDirs];                  // control flits only: this link operation, -1 for any
  int target_head_class[NumDirs];          // payload flits only: this class in slot 0, -1 for any
  int unsigned target_left[NumDirs];       // targeted flits still to corrupt
  int unsigned target_skip[NumDirs];       // matching flits to let through first

  typedef struct {
    longint unsigned at;                   // PHY cycle of the flit's first word
    int unsigned kind;
    int unsigned seq;
    int unsigned credit_class;
    int unsigned credit_count;
    bit targeted;
  } flit_error_t;

  flit_error_t flit_errors[NumDirs][$];
  int unsigned flits_seen[NumDirs][3];
  int unsigned flits_hit[NumDirs][3];

  // sending-side flit tracker
  bit trk_flit[NumDirs];
  logic [NumLanes-1:0] trk_lanes[NumDirs];
  int unsigned trk_lane0[NumDirs];
  int unsigned trk_width[NumDirs];
  logic [ScrW-1:0] trk_scr0[NumDirs];
  int unsigned trk_lane2[NumDirs];         // logical lane 2 carries the operation byte of slot 0 in word 0
  logic [ScrW-1:0] trk_scr2[NumDirs];
  int unsigned trk_words[NumDirs];
  bit trk_hit[NumDirs];
  int unsigned trk_hit_word[NumDirs];
  int unsigned trk_hit_lane[NumDirs];
  int unsigned trk_hit_bit[NumDirs];
  int unsigned trk_phys[NumDirs][NumLanes];  // physical lane of each logical lane, from the markers

  // flits rewritten with a bad format and a good CRC
  int form_kind[NumDirs];                  // kind to rewrite, -1 for none
  int unsigned form_left[NumDirs];
  int unsigned form_skip[NumDirs];
  int unsigned flits_reformed[NumDirs];
  bit form_set[NumDirs][int unsigned];     // serials of rewritten flits
  bit trk_form[NumDirs];
  int unsigned trk_form_word[NumDirs];
  int unsigned trk_form_lane[NumDirs];
  logic [31:0] trk_form_crc[NumDirs];

  initial begin
    for (int d = 0; d < NumDirs; d++) begin
      flit_error_every[d] = 0;
      for (int k = 0; k < 3; k++) begin
        flit_error_kinds[d][k] = (k == int'(FLIT_PAYLOAD));
        flits_seen[d][k] = 0;
        flits_hit[d][k] = 0;
      end
      target_kind[d] = -1;
      target_seq[d] = -1;
      target_credit[d] = 0;
      target_credit_class[d] = -1;
      target_op[d] = -1;
      target_head_class[d] = -1;
      target_left[d] = 0;
      target_skip[d] = 0;
      trk_flit[d] = 0;
      trk_lanes[d] = '0;
      trk_lane0[d] = 0;
      trk_width[d] = 16;
      trk_scr0[d] = '0;
      trk_lane2[d] = 0;
      trk_scr2[d] = '0;
      trk_words[d] = 0;
      trk_hit[d] = 0;
      trk_hit_word[d] = 0;
      trk_hit_lane[d] = 0;
      trk_hit_bit[d] = 0;
      for (int l = 0; l < NumLanes; l++) trk_phys[d][l] = l;
      form_kind[d] = -1;
      form_left[d] = 0;
      form_skip[d] = 0;
      flits_reformed[d] = 0;
      trk_form[d] = 0;
      trk_form_word[d] = 0;
      trk_form_lane[d] = 0;
      trk_form_crc[d] = '0;
    end
  end

  // CORRUPTED FLITS
  // Every flit on the sending side gets a serial number. A bit error is traced back through the skew stage to
  // the sent word it hit, so a flit counts as corrupted when a bit of one of its words on an active lane was
  // flipped, here or by the targeted injection. A flit that the sender cut short at a link exit is kept apart,
  // because its receiver drops it without a count.
  bit errors_flit_mode_only[NumDirs];      // bit errors only while the receiving die's own lanes carry flits
  longint unsigned flit_mode_since[NumDirs];  // first flit word of the sending die's current flit mode, 0 off
  int unsigned serial_next[NumDirs];
  int unsigned trk_serial[NumDirs];
  bit trk_open[NumDirs];                   // a flit is partly sent
  int unsigned serial_done[NumDirs];       // flits below this serial are finished, whole or cut
  int word_serial[NumDirs];                // flit of the word sent in this cycle, -1 for none
  logic [NumLanes-1:0] word_marker[NumDirs];  // lanes carrying a marker in this cycle
  int hist_serial[NumDirs][4];             // the same for the words in the skew history
  logic [NumLanes-1:0] hist_lanes[NumDirs][4];
  logic [NumLanes-1:0] hist_marker[NumDirs][4];
  bit corrupt_set[NumDirs][int unsigned];  // serials of corrupted flits
  bit cut_set[NumDirs][int unsigned];      // serials of flits cut short
  int unsigned flits_corrupted[NumDirs];
  int unsigned marker_bit_errors[NumDirs][NumLanes];  // flipped marker bits by sending physical lane

  initial begin
    for (int d = 0; d < NumDirs; d++) begin
      errors_flit_mode_only[d] = 0;
      flit_mode_since[d] = 0;
      serial_next[d] = 0;
      trk_serial[d] = 0;
      trk_open[d] = 0;
      serial_done[d] = 0;
      word_serial[d] = -1;
      word_marker[d] = '0;
      flits_corrupted[d] = 0;
      for (int j = 0; j < 4; j++) begin
        hist_serial[d][j] = -1;
        hist_lanes[d][j] = '0;
        hist_marker[d][j] = '0;
      end
      for (int p = 0; p < NumLanes; p++) marker_bit_errors[d][p] = 0;
    end
  end

  // Lanes of the receiving die carry flits, and have done so long enough that a flit starting now on this
  // direction reaches it after its own flit mode began.
  localparam int unsigned FlitModeMargin = 64;

  function automatic bit errors_allowed(input int unsigned dir);
    if (!errors_flit_mode_only[dir]) return 1;
    return trk_flit[1-dir] && flit_mode_since[1-dir] != 0 && now > flit_mode_since[1-dir] + longint'(FlitModeMargin);
  endfunction

  bit trace;                               // +phy_trace prints every corrupted flit

  initial trace = $test$plusargs("phy_trace");

  function automatic void note_corrupt(input int unsigned dir, input int unsigned serial);
    if (corrupt_set[dir].exists(serial)) return;
    corrupt_set[dir][serial] = 1;
    flits_corrupted[dir]++;
    if (trace)
      $display("cycle %0d: PHY %s corrupts flit %0d, receiving lanes in flit mode since %0d", now, dir_name(dir),
               serial, flit_mode_since[1-dir]);
  endfunction

  function automatic void flit_cut(input int unsigned dir);
    if (!trk_open[dir]) return;
    if (trace) $display("cycle %0d: PHY %s flit %0d cut short", now, dir_name(dir), trk_serial[dir]);
    cut_set[dir][trk_serial[dir]] = 1;
    trk_open[dir] = 0;
    serial_done[dir] = trk_serial[dir] + 1;
  endfunction

  // Skewed bit i of lane p is serial bit 3 * LaneW - shift + i of the history, so it came from the word sent
  // 3 - (3 * LaneW - shift + i) / LaneW cycles ago.
  function automatic void note_bit_error(input int unsigned dir, input int unsigned lane, input int unsigned bit_index);
    int unsigned shift;
    int unsigned age;
    shift = (skew[dir][lane] > MaxSkew) ? MaxSkew : skew[dir][lane];
    age = 3 - (3 * LaneW - shift + bit_index) / LaneW;
    if (hist_serial[dir][age] >= 0 && hist_lanes[dir][age][lane]) note_corrupt(dir, hist_serial[dir][age]);
    if (hist_marker[dir][age][lane]) marker_bit_errors[dir][lane]++;
  endfunction

  // corrupted flits sent whole, and those cut short, among the finished flits
  function automatic int unsigned corrupted_whole(input int unsigned dir);
    int unsigned count;
    count = 0;
    foreach (corrupt_set[dir][serial]) if (serial < serial_done[dir] && !cut_set[dir].exists(serial)) count++;
    return count;
  endfunction

  function automatic int unsigned corrupted_cut(input int unsigned dir);
    int unsigned count;
    count = 0;
    foreach (corrupt_set[dir][serial]) if (cut_set[dir].exists(serial)) count++;
    return count;
  endfunction

  // CORRUPTED MARKERS
  // The next flit-mode markers on the chosen sending lanes get bit 16 flipped, so the code is wrong and the
  // word is still a marker cycle on the majority of the lanes.
  localparam int unsigned MarkerHitBit = 16;

  logic [NumLanes-1:0] marker_hit_lanes[NumDirs];
  int unsigned marker_hit_left[NumDirs];
  int unsigned markers_hit[NumDirs][NumLanes];  // by sending physical lane
  longint unsigned marker_hit_at[NumDirs];      // cycle of the last corrupted marker

  initial begin
    for (int d = 0; d < NumDirs; d++) begin
      marker_hit_lanes[d] = '0;
      marker_hit_left[d] = 0;
      marker_hit_at[d] = 0;
      for (int p = 0; p < NumLanes; p++) markers_hit[d][p] = 0;
    end
  end

  function automatic void corrupt_markers(input int unsigned dir, input logic [NumLanes-1:0] lanes,
                                          input int unsigned count);
    marker_hit_lanes[dir] = lanes;
    marker_hit_left[dir] = count;
  endfunction

  function automatic logic [NumLanes-1:0][LaneW-1:0] corrupt_marker(
      input int unsigned dir, input logic [NumLanes-1:0][LaneW-1:0] word, input logic [NumLanes-1:0] markers);
    for (int p = 0; p < NumLanes; p++)
      if (marker_hit_lanes[dir][p] && markers[p]) begin
        word[p][MarkerHitBit] = !word[p][MarkerHitBit];
        markers_hit[dir][p]++;
      end
    marker_hit_left[dir]--;
    marker_hit_at[dir] = now;
    if (trace)
      $display("cycle %0d: PHY %s corrupts a marker on lanes %05h", now, dir_name(dir),
               marker_hit_lanes[dir] & markers);
    return word;
  endfunction

  // corrupt the next count flits of one kind, optionally one payload sequence or credit class
  function automatic void corrupt_next(input int unsigned dir, input int kind, input int seq, input int unsigned count,
                                       input int unsigned skip = 0);
    target_kind[dir] = kind;
    target_seq[dir] = seq;
    target_credit[dir] = 0;
    target_credit_class[dir] = -1;
    target_op[dir] = -1;
    target_head_class[dir] = -1;
    target_skip[dir] = skip;
    target_left[dir] = count;
  endfunction

  function automatic void corrupt_next_credit(input int unsigned dir, input int credit_class,
                                              input int unsigned count);
    corrupt_next(dir, int'(FLIT_PAYLOAD), -1, count);
    target_credit[dir] = 1;
    target_credit_class[dir] = credit_class;
  endfunction

  // corrupt the next count control flits that carry one link operation
  function automatic void corrupt_next_control(input int unsigned dir, input logic [7:0] op, input int unsigned count,
                                               input int unsigned skip = 0);
    corrupt_next(dir, int'(FLIT_CONTROL), -1, count, skip);
    target_op[dir] = int'(op);
  endfunction

  // corrupt the next count payload flits whose slot 0 holds a message of one class
  function automatic void corrupt_next_class(input int unsigned dir, input logic [3:0] head_class,
                                             input int unsigned count, input int unsigned skip = 0);
    corrupt_next(dir, int'(FLIT_PAYLOAD), -1, count, skip);
    target_head_class[dir] = int'(head_class);
  endfunction

  // Rewrite the next count flits of one kind to flit kind 3 and correct CRC0 to match. CRC-32 is affine, so
  // the CRC of the rewritten half is the sent CRC xor the CRC of the change xor the CRC of zeros, all by zlib.
  function automatic void reform_next(input int unsigned dir, input flit_kind_e kind, input int unsigned count,
                                      input int unsigned skip = 0);
    form_kind[dir] = int'(kind);
    form_left[dir] = count;
    form_skip[dir] = skip;
  endfunction

  function automatic int unsigned reformed_whole(input int unsigned dir);
    int unsigned count;
    count = 0;
    foreach (form_set[dir][serial]) if (serial < serial_done[dir] && !cut_set[dir].exists(serial)) count++;
    return count;
  endfunction

  function automatic bit target_match(input int unsigned dir, input flit_hdr_t hdr, input logic [7:0] head,
                                      input logic [7:0] op);
    if (target_left[dir] == 0 || target_kind[dir] < 0 || int'(hdr.kind) != target_kind[dir]) return 0;
    if (hdr.kind == FLIT_CONTROL) return target_op[dir] < 0 || int'(op) == target_op[dir];
    if (hdr.kind != FLIT_PAYLOAD) return 1;
    if (target_head_class[dir] >= 0 && int'(head[3:0]) != target_head_class[dir]) return 0;
    if (target_seq[dir] >= 0 && int'(hdr.seq) != target_seq[dir]) return 0;
    if (target_credit[dir] && hdr.credit_count == 0) return 0;
    if (target_credit[dir] && target_credit_class[dir] >= 0 && int'(hdr.credit_class) != target_credit_class[dir])
      return 0;
    return 1;
  endfunction

  function automatic int unsigned flit_error_count(input int unsigned dir, input int kind);
    int unsigned count;
    count = 0;
    foreach (flit_errors[dir][i]) if (kind < 0 || int'(flit_errors[dir][i].kind) == kind) count++;
    return count;
  endfunction

  // START MARKERS INSIDE A FLIT
  // A marker with the next count replaces one data word of a flit after its first, on every active lane. The
  // receiver restarts its beat framing and descramblers there, so the open flit is cut by the next start and
  // every flit it frames until the next real marker is garbage. The receiver's marker count runs on from the
  // extra marker, so from then on every marker it takes is a marker error on each active lane.
  int unsigned mark_left[NumDirs];
  int unsigned mark_word[NumDirs];           // data word of the flit to replace, from 1
  logic [LaneW-1:0] last_marker[NumDirs][NumLanes];
  bit mark_open[NumDirs];                    // injected, the next real marker not yet seen
  int unsigned mark_words[NumDirs];          // data words since the injected marker
  int unsigned marks_done[NumDirs];
  int unsigned mark_crc_errors[NumDirs];     // flits the receiver must count as CRC errors for them
  int unsigned mark_shift[NumDirs];          // markers put in, modulo 128
  longint unsigned marker_error_at[NumDirs][$];  // send cycles of the markers the receiver finds wrong

  initial begin
    for (int d = 0; d < NumDirs; d++) begin
      mark_left[d] = 0;
      mark_word[d] = 1;
      mark_open[d] = 0;
      mark_words[d] = 0;
      marks_done[d] = 0;
      mark_crc_errors[d] = 0;
      mark_shift[d] = 0;
      for (int p = 0; p < NumLanes; p++) last_marker[d][p] = '0;
    end
  end

  // markers sent up to a cycle that the receiver finds wrong
  function automatic int unsigned marker_errors_before(input int unsigned dir, input longint unsigned at);
    int unsigned count;
    count = 0;
    foreach (marker_error_at[dir][i]) if (marker_error_at[dir][i] <= at) count++;
    return count;
  endfunction

  function automatic void mark_next(input int unsigned dir, input int unsigned word_index);
    mark_left[dir] = 1;
    mark_word[dir] = word_index;
  endfunction

  // Runs after inject_flit_error, whose tracker has taken this cycle's words.
  function automatic logic [NumLanes-1:0][LaneW-1:0] inject_marker(
      input int unsigned dir, input logic [NumLanes-1:0][LaneW-1:0] word);
    ctrl_word_t cw;
    int unsigned flit_words;
    int unsigned index;
    flit_words = 64 / trk_width[dir];
    if (word_marker[dir] != '0) begin
      for (int p = 0; p < NumLanes; p++) if (word_marker[dir][p]) last_marker[dir][p] = word[p];
      // the cut flit, then the misframed flits, the last of them cut here unless it just ended
      if (mark_open[dir])
        mark_crc_errors[dir] += 1 + (mark_words[dir] + flit_words - 1) / flit_words;
      mark_open[dir] = 0;
      if (mark_shift[dir] != 0) marker_error_at[dir].push_back(now);
      return word;
    end
    if (word_serial[dir] < 0) return word;
    if (mark_open[dir]) begin
      mark_words[dir]++;
      return word;
    end
    index = (trk_words[dir] + flit_words - 1) % flit_words;
    if (mark_left[dir] == 0 || !trk_flit[dir] || index != mark_word[dir]) return word;
    for (int p = 0; p < NumLanes; p++) begin
      if (trk_lanes[dir][p]) begin
        cw = ctrl_word_t'(last_marker[dir][p]);
        cw.check = {1'b1, 7'(cw.check[6:0] + 7'd1)};
        word[p] = cw;
      end
    end
    if (mark_shift[dir] != 0) marker_error_at[dir].push_back(now);
    mark_shift[dir] = (mark_shift[dir] + 1) % 128;
    mark_left[dir]--;
    mark_open[dir] = 1;
    mark_words[dir] = 0;
    marks_done[dir]++;
    if (trace)
      $display("cycle %0d: PHY %s marker in word %0d of flit %0d", now, dir_name(dir), index, word_serial[dir]);
    return word;
  endfunction

  // CONTROL WORD FLIPS
  // Chosen bits of the next control words of one code are flipped on chosen logical lanes, each lane with
  // its own mask. A word whose bits 15:8 on logical lane 0 differ from flip_field is passed on, so a nak word
  // can be picked by the sequence it names. The same bit flipped in bits 15:8 and 7:0 of a nak word leaves a
  // consistent pair of sequence and check byte.
  typedef struct {
    longint unsigned at;
    logic [LaneW-1:0] sent;                // word of logical lane 0 as sent
    logic [NumLanes-1:0] lanes;            // physical lanes changed
  } flip_t;

  logic [15:0] flip_code[NumDirs];
  int flip_field[NumDirs];                 // -1 for any
  logic [MaxActive-1:0][LaneW-1:0] flip_masks[NumDirs];  // by logical lane
  int unsigned flip_left[NumDirs];
  int unsigned flip_skip[NumDirs];
  flip_t flips[NumDirs][$];

  initial begin
    for (int d = 0; d < NumDirs; d++) begin
      flip_code[d] = CodeNak;
      flip_field[d] = -1;
      flip_masks[d] = '0;
      flip_left[d] = 0;
      flip_skip[d] = 0;
    end
  end

  function automatic void flip_next_control(input int unsigned dir, input logic [15:0] code, input int field,
                                            input logic [MaxActive-1:0][LaneW-1:0] masks,
                                            input int unsigned count, input int unsigned skip = 0);
    flip_code[dir] = code;
    flip_field[dir] = field;
    flip_masks[dir] = masks;
    flip_skip[dir] = skip;
    flip_left[dir] = count;
  endfunction

  // Runs after the trackers, which take the words as the die sent them.
  function automatic logic [NumLanes-1:0][LaneW-1:0] flip_control(
      input int unsigned dir, input logic [NumLanes-1:0][LaneW-1:0] word);
    ctrl_word_t cw;
    int unsigned carriers;
    flip_t entry;
    if (flip_left[dir] == 0 || trk_lanes[dir] == '0) return word;
    carriers = 0;
    for (int p = 0; p < NumLanes; p++) begin
      cw = ctrl_word_t'(word[p]);
      if (trk_lanes[dir][p] && cw.code == flip_code[dir]) carriers++;
    end
    if (2 * carriers <= trk_width[dir]) return word;
    cw = ctrl_word_t'(word[trk_phys[dir][0]]);
    if (flip_field[dir] >= 0 && int'(cw.field) != flip_field[dir]) return word;
    if (flip_skip[dir] != 0) begin
      flip_skip[dir]--;
      return word;
    end

    entry.at = now;
    entry.sent = word[trk_phys[dir][0]];
    entry.lanes = '0;
    for (int l = 0; l < MaxActive; l++) begin
      if (l < int'(trk_width[dir]) && flip_masks[dir][l] != '0) begin
        word[trk_phys[dir][l]] = word[trk_phys[dir][l]] ^ flip_masks[dir][l];
        entry.lanes[trk_phys[dir][l]] = 1'b1;
      end
    end
    flips[dir].push_back(entry);
    flip_left[dir]--;
    if (trace)
      $display("cycle %0d: PHY %s flips control word %08h on lanes %05h", now, dir_name(dir), entry.sent,
               entry.lanes);
    return word;
  endfunction

  function automatic logic [NumLanes-1:0][LaneW-1:0] inject_flit_error(
      input int unsigned dir, input logic [NumLanes-1:0][LaneW-1:0] word);
    ctrl_word_t cw;
    logic [NumLanes-1:0] markers;
    int unsigned nak_lanes;
    int unsigned lane0;
    int pick;
    logic [LaneW-1:0] key;
    logic [LaneW-1:0] op_word;
    flit_hdr_t hdr;
    flit_error_t entry;
    bit hit;
    bit targeted;
    logic [FlitW-1:0] change;
    int unsigned index;

    markers = '0;
    nak_lanes = 0;
    lane0 = NumLanes;
    for (int p = 0; p < NumLanes; p++) begin
      cw = ctrl_word_t'(word[p]);
      if (cw.code == CodeMarker) begin
        markers[p] = 1'b1;
        if (cw.field < 8'(NumLanes)) trk_phys[dir][int'(cw.field)] = p;
        if (cw.field == 8'd0 && lane0 == NumLanes) lane0 = p;
        if (cw.field == 8'd2) trk_lane2[dir] = p;
      end
      if (cw.code == CodeNak && trk_lanes[dir][p]) nak_lanes++;
    end

    // marker cycle
    if ($countones(markers) >= 4) begin
      flit_cut(dir);
      word_marker[dir] = markers;
      cw = ctrl_word_t'(word[lane0 == NumLanes ? 0 : lane0]);
      trk_flit[dir] = cw.check[7];
      trk_lanes[dir] = markers;
      trk_width[dir] = $countones(markers);
      trk_lane0[dir] = (lane0 == NumLanes) ? 0 : lane0;
      trk_scr0[dir] = scr_seed(0);
      trk_scr2[dir] = scr_seed(2);
      trk_words[dir] = 0;
      trk_hit[dir] = 0;
      trk_form[dir] = 0;
      if (trk_flit[dir] && marker_hit_left[dir] != 0) word = corrupt_marker(dir, word, markers);
      return word;
    end
    word_marker[dir] = '0;
    if (word == '0) begin
      flit_cut(dir);
      if (trk_flit[dir]) flit_mode_since[dir] = 0;
      trk_flit[dir] = 0;
      return word;
    end
    if (!trk_flit[dir] || 2 * nak_lanes > trk_width[dir]) return word;
    if (flit_mode_since[dir] == 0) flit_mode_since[dir] = now;

    // serial of the flit this word belongs to
    if (trk_words[dir] == 0) begin
      trk_serial[dir] = serial_next[dir]++;
      trk_open[dir] = 1;
    end
    word_serial[dir] = int'(trk_serial[dir]);

    // data word of a flit
    key = scr_key(trk_scr0[dir]);
    op_word = word[trk_lane2[dir]] ^ scr_key(trk_scr2[dir]);
    if (trk_words[dir] == 0) begin
      hdr = flit_hdr_t'(word[trk_lane0[dir]] ^ key);
      hit = 0;
      targeted = 0;
      if (hdr.kind <= FLIT_CONTROL) begin
        flits_seen[dir][hdr.kind]++;
        if (target_match(dir, hdr, op_word[7:0], op_word[15:8])) begin
          if (target_skip[dir] != 0) begin
            target_skip[dir]--;
          end else begin
            hit = 1;
            targeted = 1;
            target_left[dir]--;
          end
        end
        if (!hit && flit_error_every[dir] != 0 && flit_error_kinds[dir][hdr.kind] &&
            $urandom % flit_error_every[dir] == 0)
          hit = 1;
      end
      if (hit) begin
        entry.at = now;
        entry.kind = int'(hdr.kind);
        entry.seq = int'(hdr.seq);
        entry.credit_class = int'(hdr.credit_class);
        entry.credit_count = int'(hdr.credit_count);
        entry.targeted = targeted;
        flit_errors[dir].push_back(entry);
        flits_hit[dir][hdr.kind]++;
        trk_hit[dir] = 1;
        trk_hit_word[dir] = $urandom % (64 / trk_width[dir]);
        pick = int'($urandom % trk_width[dir]);
        trk_hit_lane[dir] = 0;
        for (int p = 0; p < NumLanes; p++)
          if (trk_lanes[dir][p]) begin
            if (pick == 0) trk_hit_lane[dir] = p;
            pick--;
          end
        trk_hit_bit[dir] = $urandom % LaneW;
      end
    end
    // bad format, good CRC
    if (trk_words[dir] == 0 && form_left[dir] != 0 && int'(hdr.kind) == form_kind[dir]) begin
      if (form_skip[dir] != 0) begin
        form_skip[dir]--;
      end else begin
        form_left[dir]--;
        change = '0;
        change[8*HdrByte+18+:2] = 2'(hdr.kind) ^ 2'd3;
        word[trk_lane0[dir]] = word[trk_lane0[dir]] ^ change[8*HdrByte+:LaneW];
        index = (Crc0Byte % 64) / 4;
        trk_form[dir] = 1;
        trk_form_word[dir] = (Crc0Byte / 64) * (16 / trk_width[dir]) + index / trk_width[dir];
        trk_form_lane[dir] = trk_phys[dir][index%trk_width[dir]];
        trk_form_crc[dir] = ag_tb_crc32(change, 0, Crc0Byte) ^ ag_tb_crc32('0, 0, Crc0Byte);
        form_set[dir][trk_serial[dir]] = 1;
        flits_reformed[dir]++;
        if (trace)
          $display("cycle %0d: PHY %s rewrites flit %0d (kind %0d, sequence %0d) to kind 3", now, dir_name(dir),
                   trk_serial[dir], hdr.kind, hdr.seq);
      end
    end
    if (trk_form[dir] && trk_words[dir] == trk_form_word[dir]) begin
      word[trk_form_lane[dir]] = word[trk_form_lane[dir]] ^ trk_form_crc[dir];
      trk_form[dir] = 0;
    end

    if (trk_hit[dir] && trk_words[dir] == trk_hit_word[dir]) begin
      word[trk_hit_lane[dir]][trk_hit_bit[dir]] = !word[trk_hit_lane[dir]][trk_hit_bit[dir]];
      trk_hit[dir] = 0;
      note_corrupt(dir, trk_serial[dir]);
    end
    trk_words[dir] = (trk_words[dir] + 1) % (64 / trk_width[dir]);
    if (trk_words[dir] == 0) begin
      trk_open[dir] = 0;
      serial_done[dir] = trk_serial[dir] + 1;
    end
    return word;
  endfunction


endmodule
