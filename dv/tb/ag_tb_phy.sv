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
      delay = (wire_delay[d] < 1) ? 1 : ((wire_delay[d] > MaxDelay - 1) ? MaxDelay - 1 : wire_delay[d]);
      for (int p = 0; p < NumLanes; p++) begin
        history[d][p][3] = history[d][p][2];
        history[d][p][2] = history[d][p][1];
        history[d][p][1] = history[d][p][0];
        history[d][p][0] = tx_word[p];
        word = skewed(d, p);
        if (error_ppm[d][p] != 0) begin
          for (int i = 0; i < LaneW; i++) begin
            if ($urandom % 1000000 < error_ppm[d][p]) begin
              word[i] = !word[i];
              bit_errors[d]++;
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
  // Sets both directions so that the most skewed of the first `lanes` lanes delivers each word exactly
  // `cycles` after it left lane_tx_o. A skew of s UI holds back the last bit of a word by ceil(s / 32) cycles,
  // so the common delay is shortened by that much. Returns the shorter of the two common delays.
  function automatic int unsigned longest_wire(input int unsigned cycles, input int unsigned lanes);
    int unsigned shortest;
    shortest = MaxDelay;
    for (int d = 0; d < NumDirs; d++) begin
      wire_delay[d] = cycles - late_words(d, lanes);
      if (wire_delay[d] < shortest) shortest = wire_delay[d];
    end
    return shortest;
  endfunction

  function automatic int unsigned late_words(input int unsigned dir, input int unsigned lanes);
    int unsigned late;
    late = 0;
    for (int p = 0; p < NumLanes; p++)
      if (p < lanes && (skew[dir][p] + LaneW - 1) / LaneW > late) late = (skew[dir][p] + LaneW - 1) / LaneW;
    return late;
  endfunction

  // lane_tx_o to lane_rx_i on the slowest of the first `lanes` lanes
  function automatic int unsigned arrival(input int unsigned dir, input int unsigned lanes);
    return wire_delay[dir] + late_words(dir, lanes);
  endfunction

  // SIDEBAND
  logic [SbW-1:0] sb_msg[NumDirs][$];
  longint unsigned sb_due[NumDirs][$];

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
      a_sb_rx_valid_o <= 1'b1;
      a_sb_rx_data_o  <= sb_msg[1].pop_front();
      void'(sb_due[1].pop_front());
    end
    if (sb_msg[0].size() != 0 && sb_due[0][0] <= now) begin
      b_sb_rx_valid_o <= 1'b1;
      b_sb_rx_data_o  <= sb_msg[0].pop_front();
      void'(sb_due[0].pop_front());
    end
  end

  initial begin
    a_sb_rx_valid_o = 1'b0;
    b_sb_rx_valid_o = 1'b0;
    a_sb_rx_data_o = '0;
    b_sb_rx_data_o = '0;
  end

endmodule
