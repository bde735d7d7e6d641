// Flit packing, replay, header and CRC, beat serializer, deframing and message extraction.
module ag_flit
  import ag_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [StampW-1:0] time_i,

    // LINK STATE FROM AG_TRAIN
    input logic   flit_en_i,
    input logic   up_flag_i,
    input logic   link_up_i,
    input logic   cold_start_i,
    input width_e width_i,

    // REPLAY CONFIGURATION
    input logic [SeqW-1:0] peer_expected_seq_i,
    input logic [    15:0] rtt_i,
    input logic [    15:0] replay_timeout_i,
    input logic [     7:0] replay_limit_i,
    input logic [    15:0] nak_timer_i,

    // MESSAGES FROM AG_ARB
    input logic pick_valid_i,
    input msg_t pick_msg_i,
    input logic pick_kept_i,  // flagged stream beat for the kept slots
    input logic pick_held_i,  // a message waits in the arbiter's stage
    input logic pick_spare_i,  // spare link message, dropped if its flit has gone
    output logic pick_ready_o,  // for a kept pick
    output logic pick_placed_o,
    output logic [3:0] pack_slots_free_o,  // slots left in the flit being packed
    output logic pack_link_ok_o,  // a link message may be placed
    input logic hdr_credit_valid_i,
    input logic [ClassW-1:0] hdr_credit_class_i,
    input logic [CreditW-1:0] hdr_credit_count_i,
    output logic hdr_credit_chosen_o,  // a payload flit is chosen, hdr_credit_take_o follows
    output logic hdr_credit_take_o,

    // CONTROL MESSAGES
    input  logic                   ctrl_tx_valid_i,
    input  ctrl_msg_t              ctrl_tx_i,
    output logic                   ctrl_tx_ready_o,
    output logic                   ctrl_tx_launch_o,
    output logic                   ctrl_rx_valid_o,
    output ctrl_msg_t              ctrl_rx_o,
    output logic      [StampW-1:0] ctrl_rx_stamp_o,

    // LANES
    output logic [BeatW-1:0] tx_beat_o,
    output logic             tx_beat_valid_o,
    output logic             tx_beat_sof_o,
    input  logic             tx_beat_ready_i,
    input  logic             tx_marker_notice_i,
    input  logic             tx_flit_launch_i,
    output logic             tx_nak_hold_o,
    output logic             tx_nak_req_o,
    output logic             tx_nak_cancel_o,
    output logic [ SeqW-1:0] tx_nak_seq_o,
    input  logic             tx_nak_sent_i,
    input  logic             rx_nak_valid_i,
    input  logic [ SeqW-1:0] rx_nak_seq_i,
    input  logic [BeatW-1:0] rx_beat_i,
    input  logic             rx_beat_valid_i,
    input  logic             rx_beat_sof_i,
    input  logic             rx_flit_arrive_i,
    input  logic             rx_flit_mode_i,

    // RECEIVED TRAFFIC TO AG_ARB
    output logic                           rx_msg_valid_o,
    output msg_t                           rx_msg_o,
    output logic                           rx_credit_valid_o,
    output logic             [ ClassW-1:0] rx_credit_class_o,
    output logic             [CreditW-1:0] rx_credit_count_o,
    output logic                           rx_link_valid_o,
    output link_credit_msg_t               rx_link_o,

    // STATUS
    output logic            rx_crc_err_o,
    output logic            rx_up_flag_o,
    output logic [SeqW-1:0] rx_expected_seq_o,

    // REPLAY EVENTS
    output logic       replay_retrain_o,
    output logic       cnt_nak_o,
    output logic       cnt_replay_o,
    output logic       cnt_timeout_o,
    output logic [2:0] drop_stream_o,     // messages dropped by a cold start, this cycle
    output logic [4:0] drop_coh_o,

    // DETERMINISTIC STREAM
    input  logic [ShareW-1:0] det_keep_i,   // stream beats kept per flit, 0 outside deterministic mode
    output logic det_slot_o,  // a stream beat accepted next cycle joins the next flit
    output logic det_plain_o,  // an unflagged stream message is in the packer
    output logic [1:0] det_launch_o,  // flagged beats in the new payload flit launched now
    output logic [1:0][31:0] det_launch_due_o,
    output logic tx_new_ok_o  // no replay or drop walk holds new payload flits back
);

  `include "ag_assert.svh"

  // three buffers let the extractor finish one flit while the next is checked and a third arrives
  localparam int unsigned FlitBufs = 3;
  localparam int unsigned BufIdxW = 2;

  logic       [         3:0]            pack_count;
  slot_code_e [NumSlots-1:0]            pack_map;
  logic       [NumSlots-1:0][SlotW-1:0] pack_slots;
  logic                                 pack_take;
  logic                                 choice_due;
  ack_kind_e                            ack_kind;
  logic       [    SeqW-1:0]            ack_seq;
  logic       [         2:0]            held_stream;
  logic       [         4:0]            held_coh;
  logic       [  ShareW-1:0]            keep;
  logic       [  ShareW-1:0]            next_free;
  logic       [  ShareW-1:0]            window_beats;
  logic       [         4:0]            to_choice;
  logic                                 choice_paced;

  logic       [    SeqW-1:0]            tx_next_seq;
  logic       [    SeqW-1:0]            tx_idle_seq;
  logic                                 tx_up;
  logic                                 tx_new_ok;
  logic       [         1:0]            tx_new_stream;
  logic       [         3:0]            tx_new_coh;
  logic                                 replay_valid;
  logic       [   FlitW-1:0]            replay_flit;
  logic                                 replay_take;
  logic                                 store_valid;
  logic       [         1:0]            store_beat;
  logic       [   BeatW-1:0]            store_data;
  logic                                 rx_hdr_valid;
  flit_hdr_t                            rx_hdr;
  logic       [    SeqW-1:0]            expected_seq;
  logic       [         1:0]            walk_stream;
  logic       [         3:0]            walk_coh;

  logic       [FlitBufs-1:0]            buf_free;
  logic                                 wr_valid;
  logic       [ BufIdxW-1:0]            wr_buf;
  logic       [         1:0]            wr_beat;
  logic       [FlitBufs-1:0]            claim;
  logic       [FlitBufs-1:0]            release_buf;
  logic                                 drain_valid;
  logic       [ BufIdxW-1:0]            drain_buf;
  logic       [NumSlots-1:0]            drain_heads;
  logic       [NumSlots-1:0][      2:0] drain_len;
  msg_t                                 extract_msg;

  // TRANSMIT
  assign keep = (det_keep_i > DetShareMax) ? DetShareMax : det_keep_i;

  ag_flit_pack u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cold_start_i     (cold_start_i),
      .width_i          (width_i),
      .keep_i           (keep),
      .pick_valid_i     (pick_valid_i),
      .pick_msg_i       (pick_msg_i),
      .pick_kept_i      (pick_kept_i),
      .pick_spare_i     (pick_spare_i),
      .pick_ready_o     (pick_ready_o),
      .pick_placed_o    (pick_placed_o),
      .pack_slots_free_o(pack_slots_free_o),
      .pack_link_ok_o   (pack_link_ok_o),
      .take_i           (pack_take),
      .choice_due_i     (choice_due),
      .count_o          (pack_count),
      .map_o            (pack_map),
      .slots_o          (pack_slots),
      .next_free_o      (next_free),
      .plain_stream_o   (det_plain_o),
      .held_stream_o    (held_stream),
      .held_coh_o       (held_coh)
  );

  ag_flit_send u_send (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_i),
      .flit_en_i         (flit_en_i),
      .up_flag_i         (tx_up),
      .link_up_i         (link_up_i),
      .width_i           (width_i),
      .pack_count_i      (pack_count),
      .pack_map_i        (pack_map),
      .pack_slots_i      (pack_slots),
      .pack_take_o       (pack_take),
      .hdr_credit_valid_i(hdr_credit_valid_i),
      .hdr_credit_class_i(hdr_credit_class_i),
      .hdr_credit_count_i(hdr_credit_count_i),
      .hdr_credit_take_o (hdr_credit_take_o),
      .ack_kind_i        (ack_kind),
      .ack_seq_i         (ack_seq),
      .tx_next_seq_i     (tx_next_seq),
      .tx_idle_seq_i     (tx_idle_seq),
      .tx_new_ok_i       (tx_new_ok),
      .tx_new_stream_o   (tx_new_stream),
      .tx_new_coh_o      (tx_new_coh),
      .replay_valid_i    (replay_valid),
      .replay_flit_i     (replay_flit),
      .replay_take_o     (replay_take),
      .store_valid_o     (store_valid),
      .store_beat_o      (store_beat),
      .store_data_o      (store_data),
      .ctrl_tx_valid_i   (ctrl_tx_valid_i),
      .ctrl_tx_i         (ctrl_tx_i),
      .ctrl_tx_ready_o   (ctrl_tx_ready_o),
      .ctrl_tx_launch_o  (ctrl_tx_launch_o),
      .tx_beat_o         (tx_beat_o),
      .tx_beat_valid_o   (tx_beat_valid_o),
      .tx_beat_sof_o     (tx_beat_sof_o),
      .tx_beat_ready_i   (tx_beat_ready_i),
      .tx_marker_notice_i(tx_marker_notice_i),
      .tx_flit_launch_i  (tx_flit_launch_i),
      .tx_nak_hold_o     (tx_nak_hold_o),
      .to_choice_o       (to_choice),
      .choice_due_o      (choice_due),
      .choice_paced_o    (choice_paced),
      .flagged_launch_o  (det_launch_o),
      .flagged_due_o     (det_launch_due_o)
  );

  assign hdr_credit_chosen_o = pack_take;

  // STREAM WINDOW
  // A beat accepted in cycle t + 1 is picked in t + 2 and joins the flit chosen next if that comes later.
  // The last beats-per-flit cycles before that point form the window, which sets both the share and the
  // wait for the flit. The free kept slots of that flit count, so a change of STREAM_SHARE waits for a new
  // flit and a beat left in a kept slot from before a retrain shortens the window. A choice that the pacing
  // of an over-cap flit from before a retrain will hold back gets no window.
  assign window_beats = (next_free < keep) ? next_free : keep;
  assign det_slot_o   = (window_beats != '0) && (to_choice >= 5'd3)
                        && (to_choice <= 5'(window_beats) + 5'd2) && !choice_paced;
  assign tx_new_ok_o = tx_new_ok;

  // ACKS OF THE LOST LINK
  // With the own up flag clear, headers still ack while the receive lanes take the flits of the link that was
  // up, and for three cycles after they stop, which covers the verdict of a flit whose last beat came as they
  // stopped. The lanes always stop before the pattern step, so the flits a reset peer sends after its own cold
  // start, which ack sequence 0, are not taken against the old O and N before this die's cold start.
  logic       old_link_q;
  logic [2:0] old_link_tail_q;
  logic       rx_ack_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_link_q      <= 1'b0;
      old_link_tail_q <= '0;
    end else begin
      old_link_q      <= up_flag_i || (old_link_q && rx_flit_mode_i);
      old_link_tail_q <= {old_link_tail_q[1:0], old_link_q};
    end
  end

  assign rx_ack_valid = rx_up_flag_o && (up_flag_i || old_link_q || (old_link_tail_q != '0));

  // REPLAY
  ag_replay u_replay (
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
      .tx_next_seq_o      (tx_next_seq),
      .tx_idle_seq_o      (tx_idle_seq),
      .tx_up_o            (tx_up),
      .tx_new_ok_o        (tx_new_ok),
      .tx_new_take_i      (pack_take),
      .tx_new_stream_i    (tx_new_stream),
      .tx_new_coh_i       (tx_new_coh),
      .store_valid_i      (store_valid),
      .store_beat_i       (store_beat),
      .store_data_i       (store_data),
      .replay_valid_o     (replay_valid),
      .replay_flit_o      (replay_flit),
      .replay_take_i      (replay_take),
      .ack_kind_o         (ack_kind),
      .ack_seq_o          (ack_seq),
      .rx_expected_seq_o  (expected_seq),
      .rx_hdr_valid_i     (rx_hdr_valid),
      .rx_ack_valid_i     (rx_ack_valid),
      .rx_hdr_i           (rx_hdr),
      .rx_nak_valid_i     (rx_nak_valid_i),
      .rx_nak_seq_i       (rx_nak_seq_i),
      .tx_nak_req_o       (tx_nak_req_o),
      .tx_nak_cancel_o    (tx_nak_cancel_o),
      .tx_nak_seq_o       (tx_nak_seq_o),
      .tx_nak_sent_i      (tx_nak_sent_i),
      .retrain_o          (replay_retrain_o),
      .cnt_nak_o          (cnt_nak_o),
      .cnt_replay_o       (cnt_replay_o),
      .cnt_timeout_o      (cnt_timeout_o),
      .drop_stream_o      (walk_stream),
      .drop_coh_o         (walk_coh)
  );

  assign rx_expected_seq_o = expected_seq;

  // COLD START DROP COUNTS
  // Messages in the packer images and the one held in the arbiter's stage are lost with the cold start, and
  // are reported the cycle after it. The stage is read through pick_held_i because pick_valid_i is low while
  // the link is down. The unacked flits follow from the cycle after that.
  logic [2:0] cold_stream_q;
  logic [4:0] cold_coh_q;
  logic [ClassW-1:0] offered_class;

  assign offered_class = pick_msg_i[ClassW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cold_stream_q <= '0;
      cold_coh_q    <= '0;
    end else if (cold_start_i) begin
      cold_stream_q <= held_stream + 3'(pick_held_i && (offered_class == ClassW'(CLS_STREAM)));
      cold_coh_q    <= held_coh + 5'(pick_held_i && (offered_class >= ClassW'(CLS_CREQ)) &&
                                     (offered_class <= ClassW'(CLS_CRSP)));
    end else begin
      cold_stream_q <= '0;
      cold_coh_q    <= '0;
    end
  end

  assign drop_stream_o = cold_stream_q + 3'(walk_stream);
  assign drop_coh_o    = cold_coh_q + 5'(walk_coh);

  // RECEIVE
  ag_flit_recv #(
      .NumBufs(FlitBufs),
      .BufIdxW(BufIdxW)
  ) u_recv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .up_flag_i        (up_flag_i),
      .flit_en_i        (flit_en_i),
      .cold_start_i     (cold_start_i),
      .expected_seq_i   (expected_seq),
      .rx_beat_i        (rx_beat_i),
      .rx_beat_valid_i  (rx_beat_valid_i),
      .rx_beat_sof_i    (rx_beat_sof_i),
      .rx_flit_arrive_i (rx_flit_arrive_i),
      .rx_flit_mode_i   (rx_flit_mode_i),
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
      .ctrl_rx_valid_o  (ctrl_rx_valid_o),
      .ctrl_rx_o        (ctrl_rx_o),
      .ctrl_rx_stamp_o  (ctrl_rx_stamp_o),
      .rx_credit_valid_o(rx_credit_valid_o),
      .rx_credit_class_o(rx_credit_class_o),
      .rx_credit_count_o(rx_credit_count_o),
      .rx_crc_err_o     (rx_crc_err_o),
      .rx_up_flag_o     (rx_up_flag_o),
      .rx_hdr_valid_o   (rx_hdr_valid),
      .rx_hdr_o         (rx_hdr)
  );

  ag_flit_extract #(
      .NumBufs(FlitBufs),
      .BufIdxW(BufIdxW)
  ) u_extract (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cold_start_i (cold_start_i),
      .wr_valid_i   (wr_valid),
      .wr_buf_i     (wr_buf),
      .wr_beat_i    (wr_beat),
      .wr_data_i    (rx_beat_i),
      .claim_i      (claim),
      .release_i    (release_buf),
      .drain_valid_i(drain_valid),
      .drain_buf_i  (drain_buf),
      .drain_heads_i(drain_heads),
      .drain_len_i  (drain_len),
      .buf_free_o   (buf_free),
      .msg_valid_o  (rx_msg_valid_o),
      .link_valid_o (rx_link_valid_o),
      .msg_o        (extract_msg)
  );

  assign rx_msg_o  = extract_msg;
  assign rx_link_o = link_credit_msg_t'(extract_msg);

  // ASSERTIONS
  `AG_ASSERT(PickOnlyFitting, pick_placed_o && !pick_kept_i |-> pack_slots_free_o != '0)
  `AG_ASSERT(KeptPlacedWhenReady, pick_valid_i && pick_kept_i |-> pick_placed_o == pick_ready_o)
  `AG_ASSERT(CreditTakeOnce, hdr_credit_take_o |=> !hdr_credit_take_o)
  `AG_ASSERT(MessageOrLink, !(rx_msg_valid_o && rx_link_valid_o))
  `AG_ASSERT(NoWindowWhenPaced, choice_paced |-> !det_slot_o)
  `AG_COVER(
      WindowPaced,
      (window_beats != '0) && (to_choice >= 5'd3) && (to_choice <= 5'(window_beats) + 5'd2) && choice_paced)

endmodule
