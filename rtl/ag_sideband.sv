// Sideband message port: CRC-8, transmit arbitration and receive dispatch.
module ag_sideband
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PINS
    output logic           sb_tx_valid_o,
    input  logic           sb_tx_ready_i,
    output logic [SbW-1:0] sb_tx_data_o,
    input  logic           sb_rx_valid_i,
    input  logic [SbW-1:0] sb_rx_data_i,

    // AG_TRAIN
    input  logic    train_tx_valid_i,
    input  sb_msg_t train_tx_i,
    output logic    train_tx_ready_o,
    output logic    train_rx_valid_o,
    output sb_msg_t train_rx_o,

    // MAILBOX
    input  logic        mbox_tx_send_i,     // pulse, payload below
    input  logic [51:0] mbox_tx_payload_i,
    output logic        mbox_tx_busy_o,
    output logic        mbox_tx_done_o,     // pulse: message handed to the pins
    output logic        mbox_rx_valid_o,    // pulse
    output logic [51:0] mbox_rx_payload_o,

    // ERRORS
    output logic rx_drop_o  // pulse: bad CRC or unknown opcode
);

  `include "ag_assert.svh"

  localparam int unsigned CrcW = 8;
  localparam logic [CrcW-1:0] CrcPoly = 8'h07;
  localparam int unsigned CoveredW = SbW - CrcW;

  // MSB first over bits 63:8, initial value zero
  function automatic logic [CrcW-1:0] crc8(input logic [CoveredW-1:0] bits);
    logic [CrcW-1:0] crc;
    crc = '0;
    for (int i = CoveredW - 1; i >= 0; i--) begin
      if (crc[CrcW-1] ^ bits[i]) begin
        crc = {crc[CrcW-2:0], 1'b0} ^ CrcPoly;
      end else begin
        crc = {crc[CrcW-2:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // TRANSMIT
  // The output register loads only when empty, so the pins' ready never reaches ag_train.
  sb_msg_t        tx_q;
  sb_msg_t        tx_load;
  logic           tx_valid_q;
  logic           mbox_pending_q;
  logic    [51:0] mbox_payload_q;
  logic           load_train;
  logic           load_mbox;

  assign load_train = !tx_valid_q && train_tx_valid_i;
  assign load_mbox  = !tx_valid_q && !train_tx_valid_i && mbox_pending_q;

  always_comb begin
    tx_load = train_tx_i;
    if (!train_tx_valid_i) begin
      tx_load.op      = SB_MAILBOX;
      tx_load.payload = mbox_payload_q;
    end
    tx_load.crc = crc8({tx_load.op, tx_load.payload});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_q           <= '0;
      tx_valid_q     <= 1'b0;
      mbox_pending_q <= 1'b0;
      mbox_payload_q <= '0;
    end else begin
      if (load_train || load_mbox) begin
        tx_q       <= tx_load;
        tx_valid_q <= 1'b1;
      end else if (sb_tx_ready_i) begin
        tx_valid_q <= 1'b0;
      end
      if (mbox_tx_send_i && !mbox_pending_q) begin
        mbox_pending_q <= 1'b1;
        mbox_payload_q <= mbox_tx_payload_i;
      end else if (load_mbox) begin
        mbox_pending_q <= 1'b0;
      end
    end
  end

  assign sb_tx_valid_o    = tx_valid_q;
  assign sb_tx_data_o     = tx_q;
  assign train_tx_ready_o = !tx_valid_q;
  assign mbox_tx_busy_o   = mbox_pending_q;
  assign mbox_tx_done_o   = load_mbox;

  // RECEIVE
  logic    rx_valid_q;
  sb_msg_t rx_q;
  logic    rx_crc_ok;
  logic    rx_is_train;
  logic    rx_is_mbox;
  logic    train_rx_valid_q;
  sb_msg_t rx_msg_q;
  logic    mbox_rx_valid_q;
  logic    rx_drop_q;

  assign rx_crc_ok = crc8({rx_q.op, rx_q.payload}) == rx_q.crc;
  assign rx_is_train = rx_q.op inside {SB_TRAIN_REQ, SB_RESULT, SB_LOCKED, SB_CREDIT, SB_LINKUP,
                                       SB_RETRAIN};
  assign rx_is_mbox = rx_q.op == SB_MAILBOX;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q       <= 1'b0;
      rx_q             <= '0;
      train_rx_valid_q <= 1'b0;
      rx_msg_q         <= '0;
      mbox_rx_valid_q  <= 1'b0;
      rx_drop_q        <= 1'b0;
    end else begin
      rx_valid_q <= sb_rx_valid_i;
      if (sb_rx_valid_i) begin
        rx_q <= sb_rx_data_i;
      end
      train_rx_valid_q <= rx_valid_q && rx_crc_ok && rx_is_train;
      mbox_rx_valid_q  <= rx_valid_q && rx_crc_ok && rx_is_mbox;
      rx_drop_q        <= rx_valid_q && !(rx_crc_ok && (rx_is_train || rx_is_mbox));
      if (rx_valid_q) begin
        rx_msg_q <= rx_q;
      end
    end
  end

  assign train_rx_valid_o  = train_rx_valid_q;
  assign train_rx_o        = rx_msg_q;
  assign mbox_rx_valid_o   = mbox_rx_valid_q;
  assign mbox_rx_payload_o = rx_msg_q.payload;
  assign rx_drop_o         = rx_drop_q;

  // ASSERTIONS
  `AG_ASSERT(TxHeld, sb_tx_valid_o && !sb_tx_ready_i |=> sb_tx_valid_o && $stable(sb_tx_data_o))
  `AG_ASSERT(TxCrcRight, sb_tx_valid_o |-> crc8(sb_tx_data_o[SbW-1:CrcW]) == sb_tx_data_o[CrcW-1:0])
  `AG_ASSERT(TrainFirst, load_mbox |-> !train_tx_valid_i)
  `AG_ASSERT(OneDispatch, $onehot0({train_rx_valid_q, mbox_rx_valid_q, rx_drop_q}))
  `AG_ASSERT(NoSendWhileBusy, mbox_tx_send_i |-> !mbox_pending_q)
  `AG_ASSERT_KNOWN(TxValidKnown, sb_tx_valid_o)
  `AG_ASSERT_KNOWN(RxValidKnown, sb_rx_valid_i)
  `AG_COVER(MailboxWaits, train_tx_valid_i && mbox_pending_q && !tx_valid_q)

endmodule
