// Transmit lanes: word planning, striping, scrambling, control words and lane map.
`include "ag_assert.svh"

module ag_lane_tx
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input lane_mode_e mode_i,
    input width_e width_i,
    input  logic [NumLanes-1:0][MaxActive-1:0]  lane_sel_i,      // logical lane sent on each physical lane
    input logic [NumLanes-1:0][LaneIdxW-1:0] lane_logical_i,
    input logic [NumLanes-1:0] lane_active_i,
    input logic [15:0] am_interval_i,
    output logic [NumLanes-1:0][LaneW-1:0] lane_tx_o,
    input logic [BeatW-1:0] tx_beat_i,
    input logic tx_beat_valid_i,
    input logic tx_beat_sof_i,
    output logic tx_beat_ready_o,
    output logic tx_marker_notice_o,
    output logic tx_flit_launch_o,
    input logic tx_nak_req_i,
    input logic tx_nak_cancel_i,
    input logic [SeqW-1:0] tx_nak_seq_i,
    input logic tx_nak_hold_i,
    output logic tx_nak_sent_o
);

  localparam int unsigned PosW = 5;
  localparam int unsigned SinceW = 17;
  localparam int unsigned CountW = 7;
  localparam int unsigned WordsPerBeat = BeatW / LaneW;
  localparam logic [PosW-1:0] AlignLast = PosW'(15);  // ALIGN sends a marker every 16 words

  typedef enum logic [2:0] {
    WORD_OFF     = 3'd0,
    WORD_PATTERN = 3'd1,
    WORD_PRBS    = 3'd2,
    WORD_MARKER  = 3'd3,
    WORD_NAK     = 3'd4,
    WORD_ZERO    = 3'd5,
    WORD_DATA    = 3'd6
  } word_kind_e;

  typedef struct packed {
    word_kind_e        kind;
    logic [1:0]        word;        // word of the beat
    logic              flit_start;
    logic              flit_mode;
    logic [CountW-1:0] count;
    logic [SeqW-1:0]   seq;
  } slot_t;

  // PLANNING STATE
  lane_mode_e mode_last_q;
  logic [PosW-1:0] pos_q, pos_d;
  logic [1:0] word_q, word_d;
  logic [1:0] beat_q, beat_d;
  logic [SinceW-1:0] since_q, since_d;
  logic armed_q, armed_d;
  logic lead_q, lead_d;  // fill words before the first flit-mode marker
  logic after_marker_q, after_marker_d;
  logic [CountW-1:0] count_q, count_d;
  logic nak_pend_q, nak_pend_d;
  slot_t plan_d, plan_a_q, plan_b_q;
  logic              ready_q;
  logic              notice_q;

  logic              restart;
  logic [  PosW-1:0] pos_now;
  logic [       1:0] word_now;
  logic [       1:0] beat_now;
  logic [SinceW-1:0] since_now;
  logic [SinceW-1:0] since_next;
  logic              armed_now;
  logic              lead_now;
  logic [       1:0] word_last;
  logic [       4:0] flit_cycles;
  logic              nak_want;
  logic              flit_start;

  assign restart    = (mode_i != mode_last_q);
  assign pos_now    = restart ? '0 : pos_q;
  assign word_now   = restart ? '0 : word_q;
  assign beat_now   = restart ? '0 : beat_q;
  assign since_now  = restart ? '0 : since_q;
  assign armed_now  = restart ? 1'b0 : armed_q;
  assign lead_now   = restart ? 1'b1 : lead_q;
  assign since_next = (&since_now) ? since_now : since_now + 1'b1;
  assign flit_start = (word_now == '0) && (beat_now == '0);
  // A request that was withdrawn before its slot came is never sent, and the word carries the sequence of the
  // cycle it is planned in.
  assign nak_want   = (nak_pend_q && !tx_nak_cancel_i) || tx_nak_req_i;
  assign flit_cycles = width_cycles(width_i);

  always_comb begin
    case (width_i)
      WIDTH_X16: word_last = 2'd0;
      WIDTH_X8:  word_last = 2'd1;
      default:   word_last = 2'd3;
    endcase
  end

  // WORD PLANNING, THREE CYCLES AHEAD OF THE LANES
  always_comb begin
    plan_d         = '0;
    plan_d.kind    = WORD_OFF;
    pos_d          = pos_now;
    word_d         = word_now;
    beat_d         = beat_now;
    since_d        = since_now;
    armed_d        = armed_now;
    lead_d         = lead_now;
    after_marker_d = 1'b0;
    count_d        = count_q;
    nak_pend_d     = nak_want;

    unique case (mode_i)
      LANE_PATTERN: begin
        plan_d.kind = (pos_now == '0) ? WORD_PATTERN : WORD_PRBS;
        pos_d       = pos_now + 1'b1;
        count_d     = '0;
      end

      LANE_ALIGN: begin
        if (pos_now == '0) begin
          plan_d.kind  = WORD_MARKER;
          plan_d.count = count_q;
          count_d      = count_q + 1'b1;
        end else begin
          plan_d.kind = WORD_ZERO;
        end
        pos_d = (pos_now == AlignLast) ? '0 : pos_now + 1'b1;
      end

      LANE_FLIT: begin
        since_d = since_next;
        if (lead_now) begin
          // lead-in keeps the notice up one flit time before the first marker
          if (pos_now < PosW'(flit_cycles)) begin
            plan_d.kind = WORD_ZERO;
            pos_d       = pos_now + 1'b1;
          end else begin
            plan_d.kind      = WORD_MARKER;
            plan_d.flit_mode = 1'b1;
            plan_d.count     = count_q;
            count_d          = count_q + 1'b1;
            lead_d           = 1'b0;
            since_d          = SinceW'(1);
            after_marker_d   = 1'b1;
          end
        end else if (flit_start && armed_now) begin
          plan_d.kind      = WORD_MARKER;
          plan_d.flit_mode = 1'b1;
          plan_d.count     = count_q;
          count_d          = count_q + 1'b1;
          armed_d          = 1'b0;
          since_d          = SinceW'(1);
          after_marker_d   = 1'b1;
        end else if (nak_want && !tx_nak_hold_i && !after_marker_q) begin
          // nak words do not count towards the marker interval, so arming one flit ahead stays exact
          plan_d.kind = WORD_NAK;
          plan_d.seq  = tx_nak_seq_i;
          nak_pend_d  = 1'b0;
          since_d     = since_now;
        end else begin
          plan_d.kind       = WORD_DATA;
          plan_d.word       = word_now;
          plan_d.flit_start = flit_start;
          if (word_now == word_last) begin
            word_d = '0;
            beat_d = beat_now + 1'b1;
          end else begin
            word_d = word_now + 1'b1;
          end
          // the marker goes before the next flit once the interval has passed there
          if (flit_start) begin
            armed_d = ({1'b0, since_now} + (SinceW + 1)'(flit_cycles)) >=
                      (SinceW + 1)'(am_interval_i);
          end
        end
      end

      default: begin
        plan_d.kind = WORD_OFF;
        count_d     = '0;
      end
    endcase

    if (mode_i != LANE_FLIT) begin
      nak_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_last_q    <= LANE_OFF;
      pos_q          <= '0;
      word_q         <= '0;
      beat_q         <= '0;
      since_q        <= '0;
      armed_q        <= 1'b0;
      lead_q         <= 1'b1;
      after_marker_q <= 1'b0;
      count_q        <= '0;
      nak_pend_q     <= 1'b0;
      plan_a_q       <= '0;
      plan_b_q       <= '0;
      ready_q        <= 1'b0;
      notice_q       <= 1'b0;
    end else begin
      mode_last_q <= mode_i;
      pos_q <= pos_d;
      word_q <= word_d;
      beat_q <= beat_d;
      since_q <= since_d;
      armed_q <= armed_d;
      lead_q <= lead_d;
      after_marker_q <= after_marker_d;
      count_q <= count_d;
      nak_pend_q <= nak_pend_d;
      plan_a_q <= plan_d;
      plan_b_q <= plan_a_q;
      ready_q <= (plan_d.kind == WORD_DATA) && (plan_d.word == '0);
      notice_q       <= (mode_i == LANE_FLIT) &&
                        (armed_q || lead_q || (plan_a_q.kind == WORD_MARKER) ||
                         (plan_b_q.kind == WORD_MARKER));
    end
  end

  assign tx_beat_ready_o    = ready_q;
  assign tx_marker_notice_o = notice_q;

  // BEAT REGISTER
  logic [WordsPerBeat-1:0][LaneW-1:0] beat_data_q;

  always_ff @(posedge clk_i) begin
    if (tx_beat_ready_o && tx_beat_valid_i) begin
      beat_data_q <= tx_beat_i;
    end
  end

  // STRIPING BY WIDTH
  logic [MaxActive-1:0][LaneW-1:0] logical_word;

  always_comb begin
    for (int l = 0; l < MaxActive; l++) begin
      unique case (width_i)
        WIDTH_X16: logical_word[l] = beat_data_q[l];
        WIDTH_X8:  logical_word[l] = beat_data_q[(l%8)+8*int'(plan_b_q.word[0])];
        default:   logical_word[l] = beat_data_q[(l%4)+4*int'(plan_b_q.word)];
      endcase
    end
  end

  // LANE MAP, SCRAMBLE AND CONTROL WORDS
  logic       [NumLanes-1:0][LaneW-1:0] lane_d;
  logic       [NumLanes-1:0][LaneW-1:0] lane_q;
  logic       [NumLanes-1:0][LaneW-1:0] key;
  logic       [NumLanes-1:0][LaneW-1:0] mapped_word;
  logic       [NumLanes-1:0][ ScrW-1:0] seed;
  logic                                 scr_load;
  logic                                 scr_advance;
  ctrl_word_t                           nak_word;

  assign scr_load = (plan_b_q.kind == WORD_PATTERN) || (plan_b_q.kind == WORD_MARKER);
  assign scr_advance = (plan_b_q.kind == WORD_PRBS) || (plan_b_q.kind == WORD_ZERO) ||
                       (plan_b_q.kind == WORD_DATA);
  assign nak_word = '{code: CodeNak, field: plan_b_q.seq, check: ~plan_b_q.seq};

  for (genvar p = 0; p < NumLanes; p++) begin : gen_lane
    ctrl_word_t marker_word;
    ctrl_word_t pattern_word;

    assign seed[p] = (plan_b_q.kind == WORD_PATTERN) ? scr_seed(
        p
    ) : scr_seed(
        int'(lane_logical_i[p])
    );

    ag_scrambler u_scrambler (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .seed_i   (seed[p]),
        .load_i   (scr_load),
        .advance_i(scr_advance),
        .key_o    (key[p])
    );

    always_comb begin
      mapped_word[p] = '0;
      for (int l = 0; l < MaxActive; l++) begin
        mapped_word[p] |= {LaneW{lane_sel_i[p][l]}} & logical_word[l];
      end
    end

    assign marker_word = '{
            code: CodeMarker,
            field: 8'(lane_logical_i[p]),
            check: {plan_b_q.flit_mode, plan_b_q.count}
        };
    assign pattern_word = '{code: CodePattern, field: 8'(p), check: ~8'(p)};

    always_comb begin
      unique case (plan_b_q.kind)
        WORD_PATTERN: lane_d[p] = pattern_word;
        WORD_PRBS:    lane_d[p] = key[p];
        WORD_MARKER:  lane_d[p] = lane_active_i[p] ? marker_word : '0;
        WORD_NAK:     lane_d[p] = lane_active_i[p] ? nak_word : '0;
        WORD_ZERO:    lane_d[p] = lane_active_i[p] ? key[p] : '0;
        WORD_DATA:    lane_d[p] = lane_active_i[p] ? (mapped_word[p] ^ key[p]) : '0;
        default:      lane_d[p] = '0;
      endcase
    end
  end

  logic launch_q;
  logic nak_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q     <= '0;
      launch_q   <= 1'b0;
      nak_sent_q <= 1'b0;
    end else begin
      lane_q     <= lane_d;
      launch_q   <= (plan_b_q.kind == WORD_DATA) && plan_b_q.flit_start;
      nak_sent_q <= (plan_b_q.kind == WORD_NAK);
    end
  end

  assign lane_tx_o        = lane_q;
  assign tx_flit_launch_o = launch_q;
  assign tx_nak_sent_o    = nak_sent_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic       marker_out_q;
  logic [1:0] sof_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_out_q <= 1'b0;
    end else begin
      marker_out_q <= (plan_b_q.kind == WORD_MARKER);
    end
  end

  logic sof_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sof_beat_q <= '0;
      sof_seen_q <= 1'b0;
    end else if (mode_i != LANE_FLIT) begin
      sof_beat_q <= '0;
      sof_seen_q <= 1'b0;
    end else if (tx_beat_ready_o && tx_beat_valid_i) begin
      sof_beat_q <= tx_beat_sof_i ? 2'd1 : sof_beat_q + 1'b1;
      sof_seen_q <= 1'b1;
    end
  end

  `AG_ASSERT(
      TxSofEveryFourth,
      (mode_i == LANE_FLIT) && tx_beat_ready_o && tx_beat_valid_i && sof_seen_q |-> tx_beat_sof_i == (sof_beat_q == '0))
  `AG_ASSERT(
      TxFirstBeatSof,
      (mode_i == LANE_FLIT) && tx_beat_ready_o && tx_beat_valid_i && !sof_seen_q |-> tx_beat_sof_i)
  `AG_ASSERT(TxReadyOnlyInFlit, tx_beat_ready_o |-> (plan_a_q.kind == WORD_DATA))
  `AG_ASSERT(
      TxLaunchLatency,
      tx_beat_ready_o && tx_beat_valid_i && tx_beat_sof_i && (mode_i == LANE_FLIT) |-> ##LaneTxLat tx_flit_launch_o)
  `AG_ASSERT(TxNakOnlyInFlit, tx_nak_sent_o |-> $past(mode_i, 3) == LANE_FLIT)
  `AG_ASSERT(TxOneControlWord, !(tx_nak_sent_o && marker_out_q))
  `AG_ASSERT(
      TxNoGapInFlit,
      (mode_i == LANE_FLIT) && !restart && !lead_q |-> (plan_d.kind == WORD_DATA) || (plan_d.kind == WORD_MARKER) || (plan_d.kind == WORD_NAK))
  `AG_ASSERT(
      TxMarkerBeforeFlit,
      (plan_b_q.kind == WORD_MARKER) && plan_b_q.flit_mode |=> (plan_b_q.kind == WORD_DATA) && plan_b_q.flit_start || (mode_i != LANE_FLIT))
`else
  logic unused_sof;
  assign unused_sof = tx_beat_sof_i;
`endif
  `AG_ASSERT_KNOWN(TxReadyKnown, tx_beat_ready_o)
  `AG_COVER(TxNakWaitsForMarker, (plan_d.kind == WORD_MARKER) && nak_want && !tx_nak_hold_i)
  `AG_ASSERT_KNOWN(TxLaneKnown, lane_tx_o)

endmodule
