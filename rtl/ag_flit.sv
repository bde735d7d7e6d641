// Flit packing, header and CRC, beat serializer, deframing and message extraction.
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

    // MESSAGES FROM AG_ARB
    input  logic                     pick_valid_i,
    input  msg_t                     pick_msg_i,
    output logic                     pick_ready_o,
    output logic       [        3:0] pack_slots_free_o,   // slots left in the flit being packed
    input  logic                     hdr_credit_valid_i,
    input  logic       [ ClassW-1:0] hdr_credit_class_i,
    input  logic       [CreditW-1:0] hdr_credit_count_i,
    output logic                     hdr_credit_take_o,

    // CONTROL MESSAGES
    input  logic                   ctrl_tx_valid_i,
    input  ctrl_msg_t              ctrl_tx_i,
    output logic                   ctrl_tx_ready_o,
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
    input  logic [BeatW-1:0] rx_beat_i,
    input  logic             rx_beat_valid_i,
    input  logic             rx_beat_sof_i,
    input  logic             rx_flit_arrive_i,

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
    output logic [SeqW-1:0] rx_expected_seq_o
);

  `include "ag_assert.svh"

  // three buffers let the extractor finish one flit while the next is checked and a third arrives
  localparam int unsigned FlitBufs = 3;
  localparam int unsigned BufIdxW = 2;

  logic       [         3:0]            pack_count;
  slot_code_e [NumSlots-1:0]            pack_map;
  logic       [NumSlots-1:0][SlotW-1:0] pack_slots;
  logic                                 pack_take;
  logic                                 ack_valid;
  logic       [    SeqW-1:0]            ack_seq;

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
  ag_flit_pack u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cold_start_i     (cold_start_i),
      .width_i          (width_i),
      .pick_valid_i     (pick_valid_i),
      .pick_msg_i       (pick_msg_i),
      .pick_ready_o     (pick_ready_o),
      .pack_slots_free_o(pack_slots_free_o),
      .take_i           (pack_take),
      .count_o          (pack_count),
      .map_o            (pack_map),
      .slots_o          (pack_slots)
  );

  ag_flit_send u_send (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_i),
      .flit_en_i         (flit_en_i),
      .up_flag_i         (up_flag_i),
      .link_up_i         (link_up_i),
      .cold_start_i      (cold_start_i),
      .width_i           (width_i),
      .pack_count_i      (pack_count),
      .pack_map_i        (pack_map),
      .pack_slots_i      (pack_slots),
      .pack_take_o       (pack_take),
      .hdr_credit_valid_i(hdr_credit_valid_i),
      .hdr_credit_class_i(hdr_credit_class_i),
      .hdr_credit_count_i(hdr_credit_count_i),
      .hdr_credit_take_o (hdr_credit_take_o),
      .ack_valid_i       (ack_valid),
      .ack_seq_i         (ack_seq),
      .ctrl_tx_valid_i   (ctrl_tx_valid_i),
      .ctrl_tx_i         (ctrl_tx_i),
      .ctrl_tx_ready_o   (ctrl_tx_ready_o),
      .tx_beat_o         (tx_beat_o),
      .tx_beat_valid_o   (tx_beat_valid_o),
      .tx_beat_sof_o     (tx_beat_sof_o),
      .tx_beat_ready_i   (tx_beat_ready_i),
      .tx_marker_notice_i(tx_marker_notice_i),
      .tx_flit_launch_i  (tx_flit_launch_i),
      .tx_nak_hold_o     (tx_nak_hold_o)
  );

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
      .rx_beat_i        (rx_beat_i),
      .rx_beat_valid_i  (rx_beat_valid_i),
      .rx_beat_sof_i    (rx_beat_sof_i),
      .rx_flit_arrive_i (rx_flit_arrive_i),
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
      .rx_expected_seq_o(rx_expected_seq_o),
      .ack_valid_o      (ack_valid),
      .ack_seq_o        (ack_seq)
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
  `AG_ASSERT(PickOnlyFitting, pick_valid_i && pick_ready_o |-> pack_slots_free_o != '0)
  `AG_ASSERT(CreditTakeOnce, hdr_credit_take_o |=> !hdr_credit_take_o)
  `AG_ASSERT(MessageOrLink, !(rx_msg_valid_o && rx_link_valid_o))

endmodule
