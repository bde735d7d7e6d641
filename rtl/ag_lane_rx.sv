// Bit alignment and pattern check for one receive lane.
`include "ag_assert.svh"

module ag_lane_rx
  import ag_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic       [   LaneW-1:0] lane_i,
    input  lane_mode_e                mode_i,
    input  logic                      restart_i,          // drop the offset and the pattern results
    input  logic                      pattern_clear_i,    // restart the error count
    input  logic       [LaneIdxW-1:0] expect_lane_i,      // logical lane carried in markers
    input  logic       [         7:0] pattern_err_max_i,
    output logic       [   LaneW-1:0] word_o,
    output logic                      aligned_o,
    output logic                      pattern_good_o,
    output logic       [LaneIdxW-1:0] pattern_lane_o
);

  localparam int unsigned Offsets = LaneW;
  localparam int unsigned OffsetW = $clog2(LaneW);
  localparam int unsigned GapW = 18;
  localparam int unsigned PatternPosW = $clog2(PatternBlockWords);

  typedef enum logic [1:0] {
    AL_SEARCH = 2'd0,
    AL_WAIT   = 2'd1,
    AL_LOCKED = 2'd2
  } align_state_e;

  // INPUT AND WINDOW
  logic [  LaneW-1:0] in_q;
  logic [  LaneW-1:0] prev_q;
  logic [2*LaneW-1:0] window;
  logic [Offsets-1:0] match;
  logic [Offsets-1:0] match_q;

  assign window = {in_q, prev_q};

  // OFFSET SEARCH, ALL 32 IN PARALLEL
  // Offset o takes the word that starts at bit o + 1 of the window, so that a word which arrived whole is
  // taken from in_q rather than a cycle later from prev_q. The lane delay then grows as ceil(s / 32) cycles
  // with a skew of s UI, as the wire itself does.
  always_comb begin
    for (int o = 0; o < Offsets; o++) begin
      ctrl_word_t candidate;
      logic       pattern_hit;
      logic       marker_hit;
      candidate = window[o+1+:LaneW];
      pattern_hit = (candidate.code == CodePattern) && (candidate.check == ~candidate.field) &&
                    (candidate.field < 8'(NumLanes));
      marker_hit = (candidate.code == CodeMarker) && (candidate.field == 8'(expect_lane_i));
      unique case (mode_i)
        LANE_PATTERN:          match[o] = pattern_hit;
        LANE_ALIGN, LANE_FLIT: match[o] = marker_hit;
        default:               match[o] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q    <= '0;
      prev_q  <= '0;
      match_q <= '0;
    end else begin
      in_q    <= lane_i;
      prev_q  <= in_q;
      match_q <= restart_i ? '0 : match;
    end
  end

  // LOCK ON TWO DETECTIONS
  align_state_e state_q, state_d;
  logic [OffsetW-1:0] offset_q, offset_d;
  logic [GapW-1:0] gap_q, gap_d;
  logic [OffsetW-1:0] first_hit;
  logic [GapW-1:0]    spacing;

  // lowest hit as a prefix-OR tree, to keep the 32-way search off a ripple chain
  always_comb begin
    logic [Offsets-1:0] below;
    logic [Offsets-1:0] lowest;
    below = {match_q[Offsets-2:0], 1'b0};
    for (int step = 1; step < Offsets; step *= 2) begin
      below |= below << step;
    end
    lowest = match_q & ~below;
    first_hit = '0;
    for (int o = 0; o < Offsets; o++) begin
      first_hit |= lowest[o] ? OffsetW'(o) : '0;
    end
  end

  // zero spacing accepts the second hit at any distance
  always_comb begin
    unique case (mode_i)
      LANE_PATTERN: spacing = GapW'(PatternBlockWords);
      LANE_ALIGN:   spacing = GapW'(16);
      default:      spacing = '0;
    endcase
  end

  always_comb begin
    state_d  = state_q;
    offset_d = offset_q;
    gap_d    = (&gap_q) ? gap_q : gap_q + 1'b1;
    unique case (state_q)
      AL_SEARCH: begin
        if (|match_q) begin
          state_d  = AL_WAIT;
          offset_d = first_hit;
          gap_d    = GapW'(1);
        end
      end
      AL_WAIT: begin
        if (spacing != '0) begin
          if (gap_q == spacing) begin
            state_d = match_q[offset_q] ? AL_LOCKED : AL_SEARCH;
          end
        end else if (match_q[offset_q]) begin
          state_d = AL_LOCKED;
        end else if (&gap_q) begin
          state_d = AL_SEARCH;
        end
      end
      default: ;
    endcase
    if (restart_i) begin
      state_d = AL_SEARCH;
    end
  end

  logic [LaneW-1:0] word_q;
  logic [LaneW-1:0] check_word_q;

  // The word path takes the live window at the registered offset and runs a cycle ahead of the search.
  // The pattern checker takes it a cycle later, in step with the search, so that its first word is the
  // second detection.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= AL_SEARCH;
      offset_q     <= '0;
      gap_q        <= '0;
      word_q       <= '0;
      check_word_q <= '0;
    end else begin
      state_q      <= state_d;
      offset_q     <= offset_d;
      gap_q        <= gap_d;
      word_q       <= window[{1'b0, offset_q}+(OffsetW+1)'(1)+:LaneW];
      check_word_q <= word_q;
    end
  end

  assign word_o    = word_q;
  assign aligned_o = (state_q == AL_LOCKED);

  // PATTERN CHECK
  logic aligned_last_q;
  logic lock_edge;
  logic checking;
  logic [PatternPosW-1:0] pos_q, pos_now;
  logic [LaneIdxW-1:0] heard_q, heard_now;
  logic [7:0] errors_q, errors_d;
  logic                   good_q;
  logic       [LaneW-1:0] key;
  logic                   mismatch;
  ctrl_word_t             expect_pattern;

  assign lock_edge  = aligned_o && !aligned_last_q;
  assign checking   = (mode_i == LANE_PATTERN) && aligned_o && !restart_i;
  assign pos_now    = lock_edge ? '0 : pos_q;
  assign heard_now  = lock_edge ? check_word_q[8+:LaneIdxW] : heard_q;

  assign expect_pattern = '{
    code: CodePattern,
    field: 8'(heard_now),
    check: ~8'(heard_now)
  };

  ag_scrambler u_checker (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .seed_i   (scr_seed(int'(heard_now))),
      .load_i   (checking && (pos_now == '0)),
      .advance_i(checking && (pos_now != '0)),
      .key_o    (key)
  );

  assign mismatch = (pos_now == '0) ? (check_word_q != expect_pattern) : (check_word_q != key);
  assign errors_d = (checking && mismatch && !(&errors_q)) ? errors_q + 1'b1 : errors_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_last_q <= 1'b0;
      pos_q          <= '0;
      heard_q        <= '0;
      errors_q       <= '0;
      good_q         <= 1'b0;
    end else begin
      aligned_last_q <= aligned_o && !restart_i;
      if (restart_i && (mode_i == LANE_PATTERN)) begin
        pos_q    <= '0;
        heard_q  <= '0;
        errors_q <= '0;
        good_q   <= 1'b0;
      end else if (checking) begin
        pos_q    <= pos_now + 1'b1;
        heard_q  <= heard_now;
        errors_q <= pattern_clear_i ? '0 : errors_d;
        good_q   <= !pattern_clear_i && (errors_d <= pattern_err_max_i);
      end else if (pattern_clear_i) begin
        errors_q <= '0;
        good_q   <= 1'b0;
      end
    end
  end

  assign pattern_good_o = good_q;
  assign pattern_lane_o = heard_q;

  // ASSERTIONS
  `AG_ASSERT(RxLockedOnHit, (state_q == AL_WAIT) && (state_d == AL_LOCKED) |-> match_q[offset_q])
  `AG_ASSERT(RxOffsetHeld, (state_q == AL_LOCKED) && !restart_i |=> $stable(offset_q))
`ifndef SYNTHESIS
  // the newest bits of an aligned word left lane_i exactly two cycles earlier at every offset
  logic [LaneW-1:0] newest_mask;
  logic [LaneW-1:0] newest_bits;
  assign newest_mask = (LaneW'(2) << offset_q) - LaneW'(1);
  assign newest_bits = word_o >> (OffsetW'(LaneW - 1) - offset_q);
  `AG_ASSERT(RxWordLatency, aligned_o && $past(aligned_o) |-> newest_bits == ($past(in_q)
                            & newest_mask))
`endif
  `AG_ASSERT(RxFirstWordIsHit,
             lock_edge && (mode_i == LANE_PATTERN) |-> check_word_q[31:16] == CodePattern)
  `AG_ASSERT_KNOWN(RxAlignedKnown, aligned_o)

endmodule
