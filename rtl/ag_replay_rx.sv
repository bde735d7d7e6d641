// Receive sequence of the replay protocol: expected sequence, nak state, nak timer and the ack fields.
module ag_replay_rx
  import ag_pkg::*;
#(
    parameter int unsigned SeqWidth = SeqW,
    parameter int unsigned Window   = 32
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        up_flag_i,
    input logic        cold_start_i,
    input logic [15:0] nak_timer_i,

    // HEADERS THAT PASSED EVERY CHECK
    input logic      hdr_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input flit_hdr_t hdr_i,        // ack and credit fields are read by the transmit side
    // verilator lint_on UNUSEDSIGNAL

    // RESULTS
    output logic      [SeqWidth-1:0] expected_seq_o,
    output ack_kind_e                ack_kind_o,
    output logic      [SeqWidth-1:0] ack_seq_o,
    output logic                     nak_req_o,
    output logic                     nak_cancel_o,
    output logic      [SeqWidth-1:0] nak_seq_o,
    input  logic                     nak_sent_i,
    output logic                     cnt_nak_o
);

  `include "ag_assert.svh"

  logic [SeqWidth-1:0] expected_q;
  logic naking_q;
  logic [15:0] timer_q;
  logic up_flag_q;
  logic req_q;
  logic cancel_q;
  logic sent_q;
  logic pending_q;  // a request may still be waiting in the lanes

  logic [SeqWidth-1:0] hdr_seq;
  logic [SeqWidth-1:0] ahead;
  logic accept;
  logic gap;
  logic expiry;
  logic leave;

  // VERDICT
  assign hdr_seq = hdr_i.seq[SeqWidth-1:0];
  assign ahead  = hdr_seq - expected_q;
  assign accept = hdr_valid_i && (hdr_i.kind == FLIT_PAYLOAD) && (ahead == '0);
  assign gap    = hdr_valid_i && (ahead != '0) && (SeqWidth'(ahead - 1'b1) < SeqWidth'(Window));
  assign expiry = naking_q && (timer_q >= nak_timer_i);
  assign leave  = cold_start_i || !up_flag_i || !up_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      naking_q   <= 1'b0;
      timer_q    <= '0;
      up_flag_q  <= 1'b0;
      req_q      <= 1'b0;
      cancel_q   <= 1'b0;
      sent_q     <= 1'b0;
      pending_q  <= 1'b0;
    end else begin
      up_flag_q <= up_flag_i;
      sent_q    <= nak_sent_i;
      req_q     <= 1'b0;
      cancel_q  <= 1'b0;

      // The deframer already required the up flag. A flit accepted just before a retrain drops the flag has
      // been delivered, so it must still advance the expected sequence.
      if (cold_start_i) begin
        expected_q <= '0;
      end else if (accept) begin
        expected_q <= expected_q + 1'b1;
      end

      // Naking stops at every link-up, and the peer replays from the expected sequence it receives there.
      if (leave || accept) begin
        naking_q <= 1'b0;
        timer_q  <= '0;
        cancel_q <= pending_q;
      end else if (gap && !naking_q) begin
        naking_q <= 1'b1;
        timer_q  <= '0;
        req_q    <= 1'b1;
      end else if (expiry) begin
        timer_q <= '0;
        req_q   <= 1'b1;
      end else if (naking_q && (timer_q != '1)) begin
        timer_q <= timer_q + 1'b1;
      end

      if (req_q) begin
        pending_q <= 1'b1;
      end else if (cancel_q || nak_sent_i) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign expected_seq_o = expected_q;
  assign ack_seq_o      = expected_q;
  assign ack_kind_o     = !up_flag_i ? ACK_NONE : (naking_q ? ACK_NAK : ACK_ACK);
  assign nak_req_o      = req_q;
  assign nak_cancel_o   = cancel_q;
  assign nak_seq_o      = expected_q;
  assign cnt_nak_o      = sent_q;

  // ASSERTIONS
  `AG_ASSERT(RequestWhileNaking, nak_req_o |-> naking_q)
  `AG_ASSERT(NoRequestAndCancel, !(nak_req_o && nak_cancel_o))
  `AG_ASSERT(ExpectedMovesOnAccept, !$stable(expected_q) |-> $past(accept) || $past(cold_start_i))
  `AG_COVER(
      HeaderOutsideWindow,
      hdr_valid_i && (ahead > SeqWidth'(Window)) && (SeqWidth'(expected_q - hdr_seq) > SeqWidth'(Window)))
  `AG_ASSERT_KNOWN(RequestKnown, {nak_req_o, nak_cancel_o})
  `AG_COVER(NakTimerResend, expiry && !leave && !accept)
  `AG_COVER(CancelSent, nak_cancel_o)

endmodule
