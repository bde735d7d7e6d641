// Lane striping, scrambling, control words, alignment, deskew and lane mapping.
`include "ag_assert.svh"

module ag_lane
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONFIGURATION FROM AG_TRAIN
    input lane_mode_e        mode_i,
    input width_e            width_i,
    input lane_map_t         tx_map_i,           // logical to own TX physical lane
    input lane_map_t         rx_map_i,           // logical to peer TX physical lane
    input logic              rx_reverse_i,       // peer TX lane p arrives on RX lane 17-p
    input logic       [15:0] am_interval_i,
    input logic       [ 7:0] pattern_err_max_i,
    input logic              pattern_clear_i,    // restart the pattern checkers

    // PHYSICAL LANES
    output logic [NumLanes-1:0][LaneW-1:0] lane_tx_o,
    input  logic [NumLanes-1:0][LaneW-1:0] lane_rx_i,

    // TRANSMIT BEATS FROM AG_FLIT
    input  logic [BeatW-1:0] tx_beat_i,
    input  logic             tx_beat_valid_i,
    input  logic             tx_beat_sof_i,       // beat 0 of a flit
    output logic             tx_beat_ready_o,
    output logic             tx_marker_notice_o,  // a marker precedes the next flit start
    output logic             tx_flit_launch_o,    // first word of a flit on lane_tx_o
    input  logic             tx_nak_req_i,
    input  logic             tx_nak_cancel_i,     // withdraw a request not yet sent
    input  logic [ SeqW-1:0] tx_nak_seq_i,        // sampled when the word is planned
    input  logic             tx_nak_hold_i,       // defer nak words
    output logic             tx_nak_sent_o,

    // RECEIVE BEATS TO AG_FLIT
    output logic [BeatW-1:0] rx_beat_o,
    output logic             rx_beat_valid_o,
    output logic             rx_beat_sof_o,
    output logic             rx_flit_arrive_o,  // first word of a flit leaves deskew
    output logic             rx_nak_valid_o,
    output logic [ SeqW-1:0] rx_nak_seq_o,

    // TRAINING RESULTS TO AG_TRAIN
    output logic [NumLanes-1:0] rx_pattern_good_o,  // per RX physical lane
    output logic [NumLanes-1:0][LaneIdxW-1:0] rx_pattern_lane_o,  // lane number heard on it
    output logic rx_locked_o,  // all active lanes aligned and deskewed
    output logic rx_flit_mode_o,  // peer has switched to flits
    output logic [NumLanes-1:0] rx_marker_err_o  // pulse per RX physical lane
);
  // CONFIGURATION REGISTERS
  lane_mode_e        mode_q;
  width_e            width_q;
  width_e            rx_width_q;
  logic       [15:0] am_interval_q;
  logic       [ 7:0] pattern_err_max_q;
  logic              pattern_clear_q;
  logic [NumLanes-1:0][MaxActive-1:0] tx_sel_q, tx_sel_d;
  logic [NumLanes-1:0][LaneIdxW-1:0] tx_logical_q, tx_logical_d;
  logic [NumLanes-1:0] tx_active_q, tx_active_d;
  logic [MaxActive-1:0][NumLanes-1:0] rx_sel_q, rx_sel_d;
  logic [NumLanes-1:0][LaneIdxW-1:0] rx_expect_q, rx_expect_d;
  logic [NumLanes-1:0] rx_active_q, rx_active_d;
  logic [15:0] rx_am_interval_q;

  // static lane selects, one-hot per lane
  always_comb begin
    logic [LaneIdxW-1:0] rx_lane;
    tx_sel_d     = '0;
    tx_logical_d = '0;
    rx_sel_d     = '0;
    rx_expect_d  = '0;
    for (int l = 0; l < MaxActive; l++) begin
      rx_lane = rx_reverse_i ? LaneIdxW'(NumLanes - 1) - rx_map_i[l] : rx_map_i[l];
      for (int p = 0; p < NumLanes; p++) begin
        if ((l < width_lanes(width_i)) && (tx_map_i[l] == LaneIdxW'(p))) begin
          tx_sel_d[p][l] = 1'b1;
          tx_logical_d[p] |= LaneIdxW'(l);
        end
        if ((l < width_lanes(width_i)) && (rx_lane == LaneIdxW'(p))) begin
          rx_sel_d[l][p] = 1'b1;
          rx_expect_d[p] |= LaneIdxW'(l);
        end
      end
    end
    for (int p = 0; p < NumLanes; p++) begin
      tx_active_d[p] = |tx_sel_d[p];
      rx_active_d[p] = 1'b0;
      for (int l = 0; l < MaxActive; l++) begin
        rx_active_d[p] |= rx_sel_d[l][p];
      end
    end
  end

  // RECEIVE MODE
  // The receive side stays in flit mode for RxDrainCycles after the flit states end, covering a flit that
  // left the peer just before it stopped and is still on the wire. A peer that resets can reach us over the
  // sideband ahead of its last flits, and their acks must still be taken.
  localparam int unsigned RxDrainCycles = 64;
  localparam int unsigned DrainW = $clog2(RxDrainCycles + 1);
  localparam int unsigned QuietCycles = 8;

  lane_mode_e              rx_mode_q;
  lane_mode_e              rx_mode_last_q;
  logic       [DrainW-1:0] drain_q;
  logic       [       3:0] quiet_q;
  logic                    draining;
  logic                    drain_cut;
  logic                    rx_quiet;

  // A new mode ends a drain early. The receive side then passes through off, so the alignment restarts, and
  // its outputs stay low while the old words leave the pipeline.
  assign draining  = (rx_mode_q == LANE_FLIT) && (mode_q == LANE_OFF);
  assign drain_cut = draining && (mode_i != LANE_OFF);
  assign rx_quiet  = drain_cut || (quiet_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q        <= '0;
      quiet_q        <= '0;
      rx_mode_q      <= LANE_OFF;
      rx_mode_last_q <= LANE_OFF;
    end else begin
      if (mode_i == LANE_FLIT) begin
        drain_q <= DrainW'(RxDrainCycles);
      end else if (mode_i != LANE_OFF) begin
        drain_q <= '0;
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end

      if (drain_cut) begin
        quiet_q <= 4'(QuietCycles);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end

      if (drain_cut) begin
        rx_mode_q <= LANE_OFF;
      end else if (mode_i == LANE_OFF && drain_q != '0) begin
        rx_mode_q <= LANE_FLIT;
      end else begin
        rx_mode_q <= mode_i;
      end
      rx_mode_last_q <= rx_mode_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q            <= LANE_OFF;
      width_q           <= WIDTH_X4;
      am_interval_q     <= '0;
      pattern_err_max_q <= '0;
      pattern_clear_q   <= 1'b0;
      tx_sel_q          <= '0;
      tx_logical_q      <= '0;
      tx_active_q       <= '0;
      rx_width_q        <= WIDTH_X4;
      rx_sel_q          <= '0;
      rx_expect_q       <= '0;
      rx_active_q       <= '0;
      rx_am_interval_q  <= '0;
    end else begin
      mode_q            <= mode_i;
      width_q           <= width_i;
      am_interval_q     <= am_interval_i;
      pattern_err_max_q <= pattern_err_max_i;
      pattern_clear_q   <= pattern_clear_i;
      tx_sel_q          <= tx_sel_d;
      tx_logical_q      <= tx_logical_d;
      tx_active_q       <= tx_active_d;
      // the receive lanes keep the old maps and marker interval until a drain is over
      if (!draining) begin
        rx_width_q       <= width_i;
        rx_sel_q         <= rx_sel_d;
        rx_expect_q      <= rx_expect_d;
        rx_active_q      <= rx_active_d;
        rx_am_interval_q <= am_interval_i;
      end
    end
  end

  // TRANSMIT
  // The framer turns to idle beats in the cycle the flit states end, one cycle before mode_q follows. The
  // transmit side leaves flit mode with mode_i, so it never sends one of those beats as part of a cut flit.
  lane_mode_e tx_mode;

  assign tx_mode = ((mode_q == LANE_FLIT) && (mode_i != LANE_FLIT)) ? LANE_OFF : mode_q;

  ag_lane_tx u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (tx_mode),
      .width_i           (width_q),
      .lane_sel_i        (tx_sel_q),
      .lane_logical_i    (tx_logical_q),
      .lane_active_i     (tx_active_q),
      .am_interval_i     (am_interval_q),
      .lane_tx_o         (lane_tx_o),
      .tx_beat_i         (tx_beat_i),
      .tx_beat_valid_i   (tx_beat_valid_i),
      .tx_beat_sof_i     (tx_beat_sof_i),
      .tx_beat_ready_o   (tx_beat_ready_o),
      .tx_marker_notice_o(tx_marker_notice_o),
      .tx_flit_launch_o  (tx_flit_launch_o),
      .tx_nak_req_i      (tx_nak_req_i),
      .tx_nak_cancel_i   (tx_nak_cancel_i),
      .tx_nak_seq_i      (tx_nak_seq_i),
      .tx_nak_hold_i     (tx_nak_hold_i),
      .tx_nak_sent_o     (tx_nak_sent_o)
  );

  // RECEIVE ALIGNMENT PER PHYSICAL LANE
  logic                           linked_modes;
  logic                           align_restart;
  logic [NumLanes-1:0][LaneW-1:0] aligned_word;
  logic [NumLanes-1:0]            aligned;

  // ALIGN and FLIT share one alignment, so the delay stays fixed across that change
  assign linked_modes  = ((rx_mode_q == LANE_ALIGN) || (rx_mode_q == LANE_FLIT)) &&
                         ((rx_mode_last_q == LANE_ALIGN) || (rx_mode_last_q == LANE_FLIT));
  assign align_restart = (rx_mode_q != rx_mode_last_q) && !linked_modes;

  for (genvar p = 0; p < NumLanes; p++) begin : gen_rx
    ag_lane_rx u_rx (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .lane_i           (lane_rx_i[p]),
        .mode_i           (rx_mode_q),
        .restart_i        (align_restart),
        .pattern_clear_i  (pattern_clear_q && (rx_mode_q == LANE_PATTERN)),
        .expect_lane_i    (rx_expect_q[p]),
        .pattern_err_max_i(pattern_err_max_q),
        .word_o           (aligned_word[p]),
        .aligned_o        (aligned[p]),
        .pattern_good_o   (rx_pattern_good_o[p]),
        .pattern_lane_o   (rx_pattern_lane_o[p])
    );
  end

  // DESKEW
  logic                           deskew_run;
  logic                           deskew_restart;
  logic [NumLanes-1:0][LaneW-1:0] deskew_word;
  logic                           deskew_valid;
  logic [         6:0]            deskew_count;

  assign deskew_run = ((rx_mode_q == LANE_ALIGN) || (rx_mode_q == LANE_FLIT)) && !align_restart;

  ag_lane_deskew u_deskew (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (deskew_run),
      .restart_i    (deskew_restart),
      .lane_active_i(rx_active_q),
      .lane_expect_i(rx_expect_q),
      .word_i       (aligned_word),
      .aligned_i    (aligned),
      .word_o       (deskew_word),
      .valid_o      (deskew_valid),
      .count_o      (deskew_count)
  );

  // UNMAP, CONTROL WORDS AND BEATS
  logic                locked;
  logic                flit_mode;
  logic                beat_valid;
  logic                flit_arrive;
  logic                nak_valid;
  logic [NumLanes-1:0] marker_err;

  ag_lane_destripe u_destripe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .width_i      (rx_width_q),
      .am_interval_i(rx_am_interval_q),
      .lane_sel_i   (rx_sel_q),
      .word_i       (deskew_word),
      .valid_i      (deskew_valid),
      .count_i      (deskew_count),
      .restart_o    (deskew_restart),
      .locked_o     (locked),
      .flit_mode_o  (flit_mode),
      .beat_o       (rx_beat_o),
      .beat_valid_o (beat_valid),
      .beat_sof_o   (rx_beat_sof_o),
      .flit_arrive_o(flit_arrive),
      .nak_valid_o  (nak_valid),
      .nak_seq_o    (rx_nak_seq_o),
      .marker_err_o (marker_err)
  );

  // no stale lock while the mode is off
  assign rx_locked_o      = locked && !rx_quiet && !draining;
  assign rx_flit_mode_o   = flit_mode && !rx_quiet;
  assign rx_beat_valid_o  = beat_valid && !rx_quiet;
  assign rx_flit_arrive_o = flit_arrive && !rx_quiet;
  assign rx_nak_valid_o   = nak_valid && !rx_quiet;
  assign rx_marker_err_o  = rx_quiet ? '0 : marker_err;

  // ASSERTIONS
  for (genvar p = 0; p < NumLanes; p++) begin : gen_map_check
    `AG_ASSERT(TxMapOneToOne, deskew_run |-> $onehot0(tx_sel_q[p]))
  end
`ifndef SYNTHESIS
  for (genvar p = 0; p < NumLanes; p++) begin : gen_rx_map_check
    logic [MaxActive-1:0] column;
    for (genvar l = 0; l < MaxActive; l++) begin : gen_column
      assign column[l] = rx_sel_q[l][p];
    end
    `AG_ASSERT(RxMapOneToOne, deskew_run |-> $onehot0(column))
  end
`endif
  `AG_ASSERT(ValidWhenReady,
             (mode_i == LANE_FLIT) && (mode_q == LANE_FLIT) && tx_beat_ready_o |-> tx_beat_valid_i)
  `AG_ASSERT(
      RxDrainOnlyAfterFlits,
      rx_mode_q != mode_q |-> (rx_mode_q == LANE_FLIT && mode_q == LANE_OFF) || rx_mode_q == LANE_OFF)
  `AG_ASSERT_KNOWN(LockedKnown, rx_locked_o)
  `AG_ASSERT_KNOWN(ReadyKnown, tx_beat_ready_o)

endmodule
