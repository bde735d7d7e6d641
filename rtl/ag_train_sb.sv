// Training message build and parse on the sideband.
module ag_train_sb
  import ag_pkg::*;
#(
    parameter int unsigned AttemptW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // MESSAGE TO SEND
    input  logic                  tx_req_i,
    output logic                  tx_free_o,
    input  sb_op_e                tx_op_i,
    input  logic   [AttemptW-1:0] tx_attempt_i,
    input  logic   [AttemptW-1:0] tx_echo_i,
    input  logic                  tx_cold_i,
    input  logic                  tx_held_i,
    input  logic                  tx_pattern_i,
    input  width_e                tx_max_width_i,
    input  logic   [NumLanes-1:0] tx_mask_i,
    input  logic                  tx_reversed_i,
    input  logic   [  ClassW-1:0] tx_class_i,
    input  logic                  tx_kind_i,
    input  logic   [   RxBufAw:0] tx_reserved_i,
    input  logic   [   RxBufAw:0] tx_cap_i,
    input  logic   [    SeqW-1:0] tx_seq_i,
    input  logic   [   RxBufAw:0] tx_head_pool_i,
    input  logic   [   RxBufAw:0] tx_data_pool_i,

    // SIDEBAND
    output logic    sb_tx_valid_o,
    output sb_msg_t sb_tx_o,
    input  logic    sb_tx_ready_i,
    input  logic    sb_rx_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  sb_msg_t sb_rx_i,        // CRC checked by the sideband arbiter
    // verilator lint_on UNUSEDSIGNAL

    // MESSAGE RECEIVED
    output logic                  rx_valid_o,
    output sb_op_e                rx_op_o,
    output logic   [AttemptW-1:0] rx_attempt_o,
    output logic   [AttemptW-1:0] rx_echo_o,
    output logic                  rx_cold_o,
    output logic                  rx_held_o,
    output logic                  rx_pattern_o,
    output width_e                rx_max_width_o,
    output logic   [NumLanes-1:0] rx_mask_o,
    output logic   [  ClassW-1:0] rx_class_o,
    output logic                  rx_kind_o,
    output logic   [   RxBufAw:0] rx_reserved_o,
    output logic   [   RxBufAw:0] rx_cap_o,
    output logic   [    SeqW-1:0] rx_seq_o,
    output logic   [   RxBufAw:0] rx_head_pool_o,
    output logic   [   RxBufAw:0] rx_data_pool_o
);

  `include "ag_assert.svh"

  function automatic logic training_op(input sb_op_e op);
    return op inside {SB_TRAIN_REQ, SB_RESULT, SB_LOCKED, SB_CREDIT, SB_LINKUP, SB_RETRAIN};
  endfunction

  // PAYLOAD LAYOUT
  localparam int unsigned PayloadW = 52;
  localparam int unsigned AttemptLsb = PayloadW - AttemptW;  // 51:44
  localparam int unsigned EchoLsb = AttemptLsb - AttemptW;  // 43:36
  localparam int unsigned ColdBit = EchoLsb - 1;  // 35, request and link-up
  localparam int unsigned HeldBit = ColdBit - 1;  // 34, request
  localparam int unsigned PatternBit = HeldBit - 1;  // 33, request
  localparam int unsigned MaxWidthLsb = PatternBit - 2;  // 32:31, request
  localparam int unsigned MaskLsb = EchoLsb - NumLanes;  // 35:18, result
  localparam int unsigned ReversedBit = MaskLsb - 1;  // 17, result
  localparam int unsigned ClassLsb = EchoLsb - ClassW;  // 35:32, credit
  localparam int unsigned KindBit = ClassLsb - 1;  // 31, credit
  localparam int unsigned ReservedLsb = KindBit - CreditCountW;  // 30:22, credit
  localparam int unsigned CapLsb = ReservedLsb - CreditCountW;  // 21:13, credit
  localparam int unsigned SeqLsb = ColdBit - SeqW;  // 34:27, link-up
  localparam int unsigned HeadPoolLsb = SeqLsb - CreditCountW;  // 26:18, link-up
  localparam int unsigned DataPoolLsb = HeadPoolLsb - CreditCountW;  // 17:9, link-up

  // BUILD
  logic [PayloadW-1:0] payload;

  always_comb begin
    payload = '0;
    payload[AttemptLsb+:AttemptW] = tx_attempt_i;
    payload[EchoLsb+:AttemptW] = tx_echo_i;
    case (tx_op_i)
      SB_TRAIN_REQ: begin
        payload[ColdBit] = tx_cold_i;
        payload[HeldBit] = tx_held_i;
        payload[PatternBit] = tx_pattern_i;
        payload[MaxWidthLsb+:2] = tx_max_width_i;
      end
      SB_RESULT: begin
        payload[MaskLsb+:NumLanes] = tx_mask_i;
        payload[ReversedBit] = tx_reversed_i;
      end
      SB_CREDIT: begin
        payload[ClassLsb+:ClassW] = tx_class_i;
        payload[KindBit] = tx_kind_i;
        payload[ReservedLsb+:CreditCountW] = tx_reserved_i;
        payload[CapLsb+:CreditCountW] = tx_cap_i;
      end
      SB_LINKUP: begin
        payload[ColdBit] = tx_cold_i;
        payload[SeqLsb+:SeqW] = tx_seq_i;
        payload[HeadPoolLsb+:CreditCountW] = tx_head_pool_i;
        payload[DataPoolLsb+:CreditCountW] = tx_data_pool_i;
      end
      SB_NONE, SB_LOCKED, SB_RETRAIN, SB_MAILBOX: ;
      default: ;
    endcase
  end

  // TRANSMIT REGISTER
  logic    tx_valid_q;
  sb_msg_t tx_msg_q;

  assign tx_free_o = !tx_valid_q || sb_tx_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      tx_msg_q   <= '0;
    end else if (tx_free_o) begin
      tx_valid_q <= tx_req_i;
      if (tx_req_i) begin
        tx_msg_q.op      <= tx_op_i;
        tx_msg_q.payload <= payload;
        tx_msg_q.crc     <= '0;
      end
    end
  end

  assign sb_tx_valid_o = tx_valid_q;
  assign sb_tx_o = tx_msg_q;

  // RECEIVE REGISTER
  logic                  rx_valid_q;
  sb_op_e                rx_op_q;
  logic   [PayloadW-1:0] rx_payload_q;
  logic                  rx_training_op;

  logic                  tx_training_op;

  assign rx_training_op = training_op(sb_rx_i.op);
  assign tx_training_op = training_op(sb_tx_o.op);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q   <= 1'b0;
      rx_op_q      <= SB_NONE;
      rx_payload_q <= '0;
    end else begin
      rx_valid_q <= sb_rx_valid_i && rx_training_op;
      if (sb_rx_valid_i) begin
        rx_op_q      <= sb_rx_i.op;
        rx_payload_q <= sb_rx_i.payload;
      end
    end
  end

  // PARSE
  assign rx_valid_o = rx_valid_q;
  assign rx_op_o = rx_op_q;
  assign rx_attempt_o = rx_payload_q[AttemptLsb+:AttemptW];
  assign rx_echo_o = rx_payload_q[EchoLsb+:AttemptW];
  assign rx_cold_o = rx_payload_q[ColdBit];
  assign rx_held_o = rx_payload_q[HeldBit];
  assign rx_pattern_o = rx_payload_q[PatternBit];
  assign rx_max_width_o = width_e'(rx_payload_q[MaxWidthLsb+:2]);
  assign rx_mask_o = rx_payload_q[MaskLsb+:NumLanes];
  assign rx_class_o = rx_payload_q[ClassLsb+:ClassW];
  assign rx_kind_o = rx_payload_q[KindBit];
  assign rx_reserved_o = rx_payload_q[ReservedLsb+:CreditCountW];
  assign rx_cap_o = rx_payload_q[CapLsb+:CreditCountW];
  assign rx_seq_o = rx_payload_q[SeqLsb+:SeqW];
  assign rx_head_pool_o = rx_payload_q[HeadPoolLsb+:CreditCountW];
  assign rx_data_pool_o = rx_payload_q[DataPoolLsb+:CreditCountW];

  // ASSERTIONS
  `AG_ASSERT(SbTxStable, sb_tx_valid_o && !sb_tx_ready_i |=> sb_tx_valid_o && $stable(sb_tx_o))
  `AG_ASSERT(SbTxOpTraining, sb_tx_valid_o |-> tx_training_op)
  `AG_ASSERT_KNOWN(SbTxValidKnown, sb_tx_valid_o)
  `AG_ASSERT_KNOWN(SbRxValidKnown, sb_rx_valid_i)
  `AG_ASSERT(AttemptFits, AttemptW * 2 + NumLanes + 1 <= PayloadW)

endmodule
