// Receive after deskew: lane unmap, control words, descrambling, beat assembly and lock.
`include "ag_assert.svh"

module ag_lane_destripe
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input width_e width_i,
    input logic [15:0] am_interval_i,
    input logic [MaxActive-1:0][NumLanes-1:0] lane_sel_i,  // physical lane of each logical lane
    input logic [NumLanes-1:0][LaneW-1:0] word_i,
    input logic valid_i,
    input logic [6:0] count_i,  // count of the deskew start marker
    output logic restart_o,
    output logic locked_o,
    output logic flit_mode_o,
    output logic [BeatW-1:0] beat_o,
    output logic beat_valid_o,
    output logic beat_sof_o,
    output logic flit_arrive_o,
    output logic nak_valid_o,
    output logic [SeqW-1:0] nak_seq_o,
    output logic [NumLanes-1:0] marker_err_o
);

  localparam int unsigned CountW = 7;
  localparam int unsigned TallyW = $clog2(MaxActive + 1);
  localparam int unsigned LostW = 18;
  localparam int unsigned WordsPerBeat = BeatW / LaneW;
  localparam logic [LostW-1:0] LostFloor = LostW'(64);
  // the deskew start marker and two more must be right on every lane
  localparam logic [1:0] LockMarkers = 2'd2;

  logic [MaxActive-1:0] active;
  logic [     TallyW:0] lanes;
  logic [          1:0] word_last;

  assign lanes = (TallyW + 1)'(width_lanes(width_i));

  always_comb begin
    for (int l = 0; l < MaxActive; l++) begin
      active[l] = (l < width_lanes(width_i));
    end
    unique case (width_i)
      WIDTH_X16: word_last = 2'd0;
      WIDTH_X8:  word_last = 2'd1;
      default:   word_last = 2'd3;
    endcase
  end

  // UNMAP WITH REVERSAL
  // A nak sequence on more than half of the active lanes is also on one of the lower half of them at every
  // width, so lanes 0 to 7 are the only candidates. Their compares with every lane are registered here to
  // keep the count short.
  localparam int unsigned Candidates = MaxActive / 2;

  logic [ MaxActive-1:0][    LaneW-1:0] unmap_word;
  logic [ MaxActive-1:0][    LaneW-1:0] u_word_q;
  logic [ MaxActive-1:0]                u_marker_q;
  logic [ MaxActive-1:0]                u_nak_q;
  logic [ MaxActive-1:0]                u_nak_right_q;  // nak code and a right check byte
  logic [Candidates-1:0][MaxActive-1:0] u_same_q;  // lane carries the sequence of the candidate
  logic                                 u_valid_q;
  logic                                 flush;

  always_comb begin
    for (int l = 0; l < MaxActive; l++) begin
      unmap_word[l] = '0;
      for (int p = 0; p < NumLanes; p++) begin
        unmap_word[l] |= {LaneW{lane_sel_i[l][p]}} & word_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_word_q      <= '0;
      u_marker_q    <= '0;
      u_nak_q       <= '0;
      u_nak_right_q <= '0;
      u_same_q      <= '0;
      u_valid_q     <= 1'b0;
    end else begin
      u_word_q  <= unmap_word;
      u_valid_q <= valid_i && !flush;
      for (int l = 0; l < MaxActive; l++) begin
        u_marker_q[l] <= active[l] && (unmap_word[l][31:16] == CodeMarker);
        u_nak_q[l] <= active[l] && (unmap_word[l][31:16] == CodeNak);
        u_nak_right_q[l] <= active[l] && (unmap_word[l][31:16] == CodeNak) &&
                            (unmap_word[l][7:0] == ~unmap_word[l][15:8]);
        for (int c = 0; c < Candidates; c++) begin
          u_same_q[c][l] <= (unmap_word[l][15:8] == unmap_word[c][15:8]);
        end
      end
    end
  end

  // END OF THE PEER'S WORDS
  // A peer that leaves align or flits sends zero on every lane. That word and all after it are dropped, and
  // the restart ends the lock, so words the peer never sent cannot count as errors.
  logic [MaxActive-1:0] lane_zero;
  logic                 peer_stop;
  logic                 locked_q;

  always_comb begin
    for (int l = 0; l < MaxActive; l++) begin
      lane_zero[l] = !active[l] || (u_word_q[l] == '0);
    end
  end

  assign peer_stop = u_valid_q && locked_q && !flush && (lane_zero == '1);

  // CLASSIFY BY MAJORITY
  logic [   TallyW-1:0] marker_tally;
  logic [   TallyW-1:0] nak_tally;
  logic                 is_control;
  logic                 is_marker;
  logic                 is_nak;
  logic                 is_data;
  logic                 marker_now;
  logic                 nak_now;
  logic                 data_now;
  logic [MaxActive-1:0] marker_right;
  logic [   TallyW-1:0] flit_tally;
  logic                 marker_flit;
  logic                 nak_agreed;
  logic [     SeqW-1:0] nak_seq;
  logic [   CountW-1:0] expect_count_q;

  always_comb begin
    marker_tally = '0;
    nak_tally    = '0;
    flit_tally   = '0;
    for (int l = 0; l < MaxActive; l++) begin
      marker_tally += TallyW'(u_marker_q[l]);
      nak_tally += TallyW'(u_nak_q[l]);
      flit_tally += TallyW'(u_marker_q[l] && u_word_q[l][7]);
    end
  end

  assign is_control = ({(TallyW + 1)'(marker_tally) + (TallyW + 1)'(nak_tally), 1'b0} >
                       {1'b0, lanes});
  assign is_marker = u_valid_q && is_control && (marker_tally >= nak_tally);
  assign is_nak = u_valid_q && is_control && (marker_tally < nak_tally);
  assign is_data = u_valid_q && !is_control && !peer_stop;
  assign marker_now = is_marker && !flush;
  assign nak_now = is_nak && !flush;
  assign data_now = is_data && !flush;

  always_comb begin
    for (int l = 0; l < MaxActive; l++) begin
      marker_right[l] = u_marker_q[l] && (u_word_q[l][15:8] == 8'(l)) &&
                        (u_word_q[l][6:0] == expect_count_q);
    end
  end

  // FIELDS BY MAJORITY
  logic [Candidates-1:0][TallyW-1:0] agree;
  logic [Candidates-1:0]             nak_win;

  assign marker_flit = ({(TallyW + 1)'(flit_tally), 1'b0} > {1'b0, lanes});

  always_comb begin
    for (int c = 0; c < Candidates; c++) begin
      agree[c] = '0;
      for (int l = 0; l < MaxActive; l++) begin
        agree[c] += TallyW'(u_nak_right_q[l] && u_same_q[c][l]);
      end
      nak_win[c] = ({(TallyW + 1)'(agree[c]), 1'b0} > {1'b0, lanes});
    end
  end

  // at most one sequence can win, so the winners are ORed
  always_comb begin
    nak_seq = '0;
    for (int c = 0; c < Candidates; c++) begin
      nak_seq |= {SeqW{nak_win[c]}} & u_word_q[c][15:8];
    end
  end

  assign nak_agreed = |nak_win;

  // FLIT FRAMING
  logic       framed_q;
  logic [1:0] frame_word_q;
  logic [1:0] frame_beat_q;
  logic       flit_first;

  assign flit_first = is_data && framed_q && (frame_word_q == '0) && (frame_beat_q == '0);

  logic arrive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_count_q <= '0;
      framed_q       <= 1'b0;
      frame_word_q   <= '0;
      frame_beat_q   <= '0;
      arrive_q       <= 1'b0;
    end else begin
      arrive_q <= flit_first && locked_q && !flush;

      if (!u_valid_q || flush) begin
        expect_count_q <= count_i;
      end else if (is_marker) begin
        expect_count_q <= expect_count_q + 1'b1;
      end

      if (!u_valid_q || flush) begin
        framed_q     <= 1'b0;
        frame_word_q <= '0;
        frame_beat_q <= '0;
      end else if (is_marker) begin
        framed_q     <= marker_flit;
        frame_word_q <= '0;
        frame_beat_q <= '0;
      end else if (is_data && framed_q) begin
        if (frame_word_q == word_last) begin
          frame_word_q <= '0;
          frame_beat_q <= frame_beat_q + 1'b1;
        end else begin
          frame_word_q <= frame_word_q + 1'b1;
        end
      end
    end
  end

  // DESCRAMBLE
  logic [MaxActive-1:0][LaneW-1:0] key;
  logic [MaxActive-1:0][LaneW-1:0] clear_word;

  for (genvar l = 0; l < MaxActive; l++) begin : gen_descramble
    ag_scrambler u_descrambler (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .seed_i   (scr_seed(l)),
        .load_i   (marker_now),
        .advance_i(data_now),
        .key_o    (key[l])
    );
    assign clear_word[l] = u_word_q[l] ^ key[l];
  end

  // BEAT ASSEMBLY
  logic [WordsPerBeat-1:0][LaneW-1:0] beat_q;
  logic                               beat_valid_q;
  logic                               beat_sof_q;
  logic                               take;

  assign take = data_now && framed_q && locked_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < WordsPerBeat; j++) begin
      unique case (width_i)
        WIDTH_X16: begin
          if (take) begin
            beat_q[j] <= clear_word[j];
          end
        end
        WIDTH_X8: begin
          if (take && (frame_word_q == 2'(j / 8))) begin
            beat_q[j] <= clear_word[j%8];
          end
        end
        default: begin
          if (take && (frame_word_q == 2'(j / 4))) begin
            beat_q[j] <= clear_word[j%4];
          end
        end
      endcase
    end
  end

  // LOCK AND MARKER ERRORS
  logic [          1:0] good_markers_q;
  logic [    LostW-1:0] lost_q;
  logic [    LostW-1:0] lost_limit;
  logic                 lost;
  logic [MaxActive-1:0] error_logical;
  logic [ NumLanes-1:0] error_physical;
  logic [ NumLanes-1:0] marker_err_q;
  logic                 flit_mode_q;
  logic                 restart_q;
  logic                 nak_valid_q;
  logic [     SeqW-1:0] nak_seq_q;
  logic                 all_right;

  assign lost_limit = ({1'b0, am_interval_i, 1'b0} > LostFloor) ? {1'b0, am_interval_i, 1'b0} :
                      LostFloor;
  assign lost = data_now && (lost_q >= lost_limit);
  assign all_right = ((marker_right | ~active) == '1);
  assign flush = restart_q;

  always_comb begin
    error_logical = '0;
    if (marker_now && locked_q) begin
      error_logical = active & ~marker_right;
    end else if (lost && locked_q) begin
      error_logical = active;
    end
    error_physical = '0;
    for (int p = 0; p < NumLanes; p++) begin
      for (int l = 0; l < MaxActive; l++) begin
        error_physical[p] |= lane_sel_i[l][p] & error_logical[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_markers_q <= '0;
      lost_q         <= '0;
      locked_q       <= 1'b0;
      restart_q      <= 1'b0;
      flit_mode_q    <= 1'b0;
      marker_err_q   <= '0;
      beat_valid_q   <= 1'b0;
      beat_sof_q     <= 1'b0;
      nak_valid_q    <= 1'b0;
      nak_seq_q      <= '0;
    end else begin
      restart_q    <= 1'b0;
      marker_err_q <= error_physical;
      beat_valid_q <= take && (frame_word_q == word_last);
      beat_sof_q   <= take && (frame_word_q == word_last) && (frame_beat_q == '0);
      nak_valid_q  <= nak_now && nak_agreed && locked_q;
      nak_seq_q    <= nak_seq;

      if (marker_now || lost) begin
        lost_q <= '0;
      end else if (data_now || nak_now) begin
        lost_q <= (&lost_q) ? lost_q : lost_q + 1'b1;
      end

      if (peer_stop) begin
        restart_q <= 1'b1;
      end

      if (!valid_i || flush) begin
        good_markers_q <= '0;
        lost_q         <= '0;
        locked_q       <= 1'b0;
        flit_mode_q    <= 1'b0;
      end else if (!locked_q) begin
        if (marker_now && all_right) begin
          good_markers_q <= good_markers_q + 1'b1;
          locked_q       <= (good_markers_q == LockMarkers);
          flit_mode_q    <= (good_markers_q == LockMarkers) && marker_flit;
        end else if ((marker_now && !all_right) || lost) begin
          restart_q <= 1'b1;
        end
      end else if (marker_now && marker_flit) begin
        flit_mode_q <= 1'b1;
      end
    end
  end

  assign restart_o     = restart_q;
  assign locked_o      = locked_q;
  assign flit_mode_o   = flit_mode_q;
  assign beat_o        = beat_q;
  assign beat_valid_o  = beat_valid_q;
  assign beat_sof_o    = beat_sof_q;
  assign flit_arrive_o = arrive_q;
  assign nak_valid_o   = nak_valid_q;
  assign nak_seq_o     = nak_seq_q;
  assign marker_err_o  = marker_err_q;

  // ASSERTIONS
  `AG_ASSERT(DestripeOneClass, $onehot0({marker_now, nak_now, data_now}))
  `AG_ASSERT(DestripeBeatFramed, beat_valid_o |-> $past(locked_q))
  `AG_ASSERT(DestripeArriveWithSof, (width_i == WIDTH_X16) && $stable(width_i)
                                    |-> flit_arrive_o == (beat_valid_o && beat_sof_o))
  `AG_ASSERT_KNOWN(DestripeValidKnown, beat_valid_o)
  `AG_COVER(DestripeNakMidBeat, nak_now && framed_q && (frame_word_q != '0))
  `AG_COVER(DestripeNakIgnored, nak_now && locked_q && !nak_agreed)
  `AG_COVER(DestripeFlitOutvoted, marker_now && locked_q && (marker_flit != u_word_q[0][7]))
`ifndef SYNTHESIS
  for (genvar c = 0; c < Candidates; c++) begin : gen_nak_check
    `AG_ASSERT(DestripeOneNakSequence, nak_win[c] |-> nak_seq == u_word_q[c][15:8])
  end
`endif
  `AG_COVER(DestripeMarkerError, |marker_err_o)
  `AG_ASSERT_KNOWN(DestripeErrKnown, marker_err_o)

endmodule
