// One coherence class: transmit queue and output FIFO.
module ag_coh_class
  import ag_pkg::*;
#(
    parameter  msg_class_e  Class   = CLS_CREQ,
    parameter  int unsigned TxDepth = 2,
    parameter  int unsigned RxDepth = 4,
    localparam int unsigned LostW   = $clog2(TxDepth + 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic cold_start_i,
    input logic enable_i,

    // AGENT SIDE
    input  logic                   tx_valid_i,
    output logic                   tx_ready_o,
    input  logic [CohPayloadW-1:0] tx_payload_i,
    input  logic                   tx_has_data_i,
    input  logic [          511:0] tx_data_i,
    output logic                   rx_valid_o,
    input  logic                   rx_ready_i,
    output logic [CohPayloadW-1:0] rx_payload_o,
    output logic                   rx_has_data_o,
    output logic [          511:0] rx_data_o,

    // CLASS QUEUE
    output logic queue_valid_o,
    output msg_t queue_msg_o,
    input  logic queue_ready_i,
    output logic class_ready_o,
    input  logic class_valid_i,
    input  msg_t class_msg_i,

    // EVENTS
    output logic [LostW-1:0] lost_o  // messages dropped this cycle
);

  `include "ag_assert.svh"

  localparam int unsigned TxCountW = $clog2(TxDepth + 1);
  localparam int unsigned RxCountW = $clog2(RxDepth + 1);
  localparam int unsigned RxRoom = RxBufRdLat + 1;

  typedef struct packed {
    logic                   has_data;
    logic [CohPayloadW-1:0] payload;
    logic [511:0]           data;
  } entry_t;

  // TRANSMIT
  coh_msg_t                tx_new;
  coh_msg_t                tx_head;
  logic                    tx_accept;
  logic                    tx_fifo_valid;
  logic     [TxCountW-1:0] tx_count;
  logic     [TxCountW-1:0] tx_count_next;
  logic                    tx_ready_q;

  assign tx_accept = tx_valid_i && tx_ready_q;

  always_comb begin
    tx_new          = '0;
    tx_new.head.cls = Class;
    tx_new.head.len = tx_has_data_i ? LenData : LenAddr;
    tx_new.payload  = tx_payload_i;
    tx_new.data     = tx_has_data_i ? tx_data_i : '0;
  end

  ag_msg_fifo #(
      .Width(MsgW),
      .Depth(TxDepth)
  ) u_tx_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (tx_accept),
      .push_data_i (tx_new),
      .pop_i       (queue_valid_o && queue_ready_i),
      .valid_o     (tx_fifo_valid),
      .head_o      (tx_head),
      .count_o     (tx_count),
      .count_next_o(tx_count_next)
  );

  assign queue_valid_o = tx_fifo_valid;
  assign queue_msg_o   = tx_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_ready_q <= 1'b0;
    end else begin
      tx_ready_q <= (tx_count_next < TxCountW'(TxDepth)) && link_up_i && enable_i && !cold_start_i;
    end
  end

  assign tx_ready_o = tx_ready_q;

  // a message accepted in the cold link-up cycle is dropped with the queue
  always_comb begin
    lost_o = '0;
    if (cold_start_i) begin
      lost_o = tx_count + LostW'(tx_accept);
    end
  end

  // RECEIVE
  coh_msg_t                rx_in;
  entry_t                  rx_entry;
  entry_t                  rx_head;
  logic                    rx_fifo_valid;
  logic     [RxCountW-1:0] rx_count;
  logic     [RxCountW-1:0] rx_count_next;
  logic                    rx_ready_q;

  assign rx_in             = coh_msg_t'(class_msg_i);
  assign rx_entry.has_data = rx_in.head.len == LenData;
  assign rx_entry.payload  = rx_in.payload;
  assign rx_entry.data     = rx_entry.has_data ? rx_in.data : '0;

  ag_msg_fifo #(
      .Width($bits(entry_t)),
      .Depth(RxDepth)
  ) u_rx_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (class_valid_i),
      .push_data_i (rx_entry),
      .pop_i       (rx_valid_o && rx_ready_i),
      .valid_o     (rx_fifo_valid),
      .head_o      (rx_head),
      .count_o     (rx_count),
      .count_next_o(rx_count_next)
  );

  assign rx_valid_o    = rx_fifo_valid;
  assign rx_payload_o  = rx_head.payload;
  assign rx_has_data_o = rx_head.has_data;
  assign rx_data_o     = rx_head.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ready_q <= 1'b0;
    end else begin
      rx_ready_q <= RxCountW'(RxDepth) - rx_count_next >= RxCountW'(RxRoom);
    end
  end

  assign class_ready_o = rx_ready_q;

  // ASSERTIONS
  `AG_ASSERT(OutValidHeld, rx_valid_o && !rx_ready_i |=> rx_valid_o)
  `AG_ASSERT(OutDataHeld, rx_valid_o && !rx_ready_i |=> $stable({rx_payload_o, rx_has_data_o,
                                                                 rx_data_o}))
  `AG_ASSERT(OfferHeld, queue_valid_o && !queue_ready_i && !cold_start_i |=> queue_valid_o)
  `AG_ASSERT(OfferStable, queue_valid_o && !queue_ready_i && !cold_start_i |=> $stable(queue_msg_o))
  `AG_ASSERT(NoTakeAtCold, !(queue_valid_o && queue_ready_i && cold_start_i))
  `AG_ASSERT(RxRoomKept,
             class_valid_i |-> rx_count < RxCountW'(RxDepth) || (rx_valid_o && rx_ready_i))
  `AG_ASSERT(RxClassRight, class_valid_i |-> rx_in.head.cls == ClassW'(Class))
  `AG_ASSERT(RxLengthLegal, class_valid_i |-> rx_in.head.len inside {LenAddr, LenData})
  `AG_ASSERT(AcceptOnlyWhenUp, tx_ready_o |-> $past(link_up_i && enable_i))
  `AG_ASSERT_KNOWN(OutValidKnown, rx_valid_o)
  `AG_ASSERT_KNOWN(OfferKnown, queue_valid_o)
  `AG_COVER(LostAtCold, lost_o != '0)

endmodule
