// Credits, class arbitration and the shared receive buffer.
module ag_arb
  import ag_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              link_up_i,
    input logic                              cold_start_i,
    input credit_adv_t                       peer_adv_i,
    input credit_adv_t                       local_adv_i,
    input logic        [NumClasses-1:0][3:0] weight_i,
    input logic                              det_mode_i,

    // TRANSMIT QUEUE HEADS FROM AG_PROTO
    input  logic [NumClasses-1:0] tx_valid_i,
    input  msg_t [NumClasses-1:0] tx_msg_i,
    output logic [NumClasses-1:0] tx_ready_o,

    // TO AG_FLIT
    output logic pick_valid_o,
    output msg_t pick_msg_o,
    output logic pick_kept_o,  // a flagged stream beat for the slots kept in the next flit
    output logic pick_held_o,  // a message waits in the stage, link up or not
    output logic pick_spare_o,  // the staged link message is dropped if its flit has gone
    input logic pick_ready_i,  // for a kept pick
    input logic [3:0] pack_slots_free_i,
    input logic pack_link_ok_i,
    // verilator lint_off UNUSEDSIGNAL
    input logic pick_placed_i,  // checks only
    // verilator lint_on UNUSEDSIGNAL

    // DETERMINISTIC STREAM
    output logic [StreamBankW-1:0] stream_bank_o,  // stream credits held for accepted beats
    output logic stream_staged_o,  // the stage holds a stream message
    output logic hdr_credit_valid_o,
    output credit_code_t hdr_credit_class_o,
    output logic [CreditW-1:0] hdr_credit_count_o,
    input logic hdr_credit_chosen_i,  // a payload flit is chosen, its header takes the return next
    input logic hdr_credit_take_i,

    // FROM AG_FLIT
    input logic                           rx_msg_valid_i,
    input msg_t                           rx_msg_i,
    input logic                           rx_credit_valid_i,
    input credit_code_t                   rx_credit_class_i,
    input logic             [CreditW-1:0] rx_credit_count_i,
    input logic                           rx_link_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input link_credit_msg_t               rx_link_i,          // counts only
    // verilator lint_on UNUSEDSIGNAL

    // RECEIVED MESSAGES TO AG_PROTO
    input  logic [NumClasses-1:0] rx_class_ready_i,  // room for a message RxBufRdLat cycles on
    input  logic [NumClasses-1:0] rx_class_first_i,  // deterministic release pulls, read first
    output logic                  rx_stream_held_o,  // the buffer holds a stream message
    output logic                  rx_valid_o,
    output msg_t                  rx_msg_o,

    // STATUS
    output logic           [CreditCountW-1:0] rxbuf_used_o,       // head store
    output logic           [CreditCountW-1:0] rxbuf_data_used_o,
    output logic                              rxbuf_overflow_o,
    output credit_mirror_t                    mirror_o
);

  `include "ag_assert.svh"

  typedef logic [NumClasses-1:0] class_vec_t;
  typedef logic [3:0] slots_t;

  localparam slots_t SpareSlotsMax = slots_t'(MaxMsgSlots - 1);

  // TRANSMIT HEADS
  msg_head_t  [NumClasses-1:0] tx_head;
  class_vec_t                  full_size;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      tx_head[c]   = msg_head_t'(tx_msg_i[c][$bits(msg_head_t)-1:0]);
      full_size[c] = 32'(tx_head[c].len) == MaxMsgSlots;
    end
  end

  // DETERMINISTIC STREAM HEAD
  // A flagged beat skips the stage and the round robin. It goes from the queue head into the slots its flit
  // keeps for the stream, with a credit taken earlier into the bank, in the cycle after its acceptance.
  // verilator lint_off UNUSEDSIGNAL
  stream_msg_t stream_head;  // flag only
  // verilator lint_on UNUSEDSIGNAL
  logic        stream_flagged;
  logic        direct_valid;
  logic        direct_take;

  assign stream_head    = stream_msg_t'(tx_msg_i[CLS_STREAM]);
  assign stream_flagged = tx_valid_i[CLS_STREAM] && stream_head.det;

  // OUTPUT STAGE
  // One registered message towards ag_flit, shown while the link is up and no kept pick goes ahead of it.
  // The packer reports only registered state, and the transfer rule is worked out on both sides: the
  // message goes when it fits the free slots, a link message only with pack_link_ok_i, and a dropped one
  // never. No path therefore runs from ag_flit through this unit and back.
  logic                     stage_valid_q;
  msg_t                     stage_msg_q;
  logic   [            2:0] stage_len_q;
  logic                     stage_spare_q;  // link message picked for a flit tail
  logic                     stage_shown;
  logic                     stage_room;
  logic                     link_staged;
  logic                     stage_accept;
  logic                     stage_drop;
  logic                     stage_open;
  logic                     stage_stream;
  slots_t                   free_after;
  logic   [StreamBankW-1:0] bank_q;
  logic                     bank_fill;
  logic                     bank_flush;

  // The flit a tail link message was picked for can close on its message cap or go to the sender before the
  // message is placed. If data messages were waiting in the cycle before, the message is then dropped rather
  // than opening the next flit, where it would cost one of them its slots, and its counts are owed again.
  // Without waiting data it opens the next flit, so light traffic still returns every counter at once.
  logic                     data_waiting_q;

  assign stage_drop = stage_valid_q && stage_spare_q && link_up_i && data_waiting_q
                      && (pack_slots_free_i > SpareSlotsMax);
  assign stage_stream = stage_valid_q && (stage_msg_q[ClassW-1:0] == ClassW'(CLS_STREAM));
  assign link_staged = stage_msg_q[ClassW-1:0] == ClassW'(CLS_LINK);
  assign direct_valid = stream_flagged && link_up_i && !cold_start_i && (bank_q != '0) && !stage_stream;
  assign stage_shown = stage_valid_q && link_up_i && !direct_valid;
  assign stage_room = (slots_t'(stage_len_q) <= pack_slots_free_i) && (!link_staged || pack_link_ok_i);
  assign pick_valid_o = direct_valid || stage_shown;
  assign pick_msg_o = direct_valid ? tx_msg_i[CLS_STREAM] : stage_msg_q;
  assign pick_kept_o = direct_valid;
  assign pick_held_o = stage_valid_q;
  assign pick_spare_o = stage_spare_q && data_waiting_q;
  assign direct_take = direct_valid && pick_ready_i;
  assign stage_accept = stage_shown && !stage_drop && stage_room;
  assign stage_open = !stage_valid_q || stage_accept || stage_drop;
  assign free_after = pack_slots_free_i - (stage_accept ? slots_t'(stage_len_q) : '0);

  // RETURNED CREDITS BY KIND
  typedef logic [CreditReturnW-1:0] return_t;

  return_t [NumCreditCodes-1:0] code_return;
  return_t [    NumClasses-1:0] head_return;
  return_t [    NumClasses-1:0] data_return;

  always_comb begin
    for (int unsigned k = 0; k < NumCreditCodes; k++) begin
      code_return[k] = ((rx_credit_valid_i && 32'(rx_credit_class_i) == k) ? return_t'(rx_credit_count_i) : '0)
                     + (rx_link_valid_i ? return_t'(rx_link_i.count[k]) : '0);
    end
    for (int unsigned c = 0; c < NumClasses; c++) begin
      head_return[c] = code_return[c];
      data_return[c] = '0;
      if (AlwaysDataClasses[c]) begin
        data_return[c] = code_return[c];
      end else if (c >= DataCodeClass) begin
        data_return[c] = code_return[c-DataCodeClass+DataCodeBase];
      end
    end
    // bank credits left over after deterministic mode go back to the mirrors
    if (bank_flush) begin
      head_return[CLS_STREAM] = head_return[CLS_STREAM] + return_t'(bank_q);
      data_return[CLS_STREAM] = data_return[CLS_STREAM] + return_t'(bank_q);
    end
  end

  // SENDER CREDITS
  // A message takes a head credit, and a message longer than one slot also takes a data credit.
  class_vec_t head_ok;
  class_vec_t data_ok;
  class_vec_t needs_data;
  class_vec_t credit_ok;
  class_vec_t data_take;
  class_vec_t data_credit_take;
  class_vec_t head_take_all;
  class_vec_t data_take_all;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      needs_data[c] = tx_head[c].len > 3'd1;
    end
  end

  assign credit_ok        = head_ok & (~needs_data | data_ok);
  assign data_credit_take = data_take & needs_data;
  assign head_take_all    = data_take | (class_vec_t'(bank_fill) << CLS_STREAM);
  assign data_take_all    = data_credit_take | (class_vec_t'(bank_fill) << CLS_STREAM);

  ag_credit_tx u_head_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (cold_start_i),
      .reserved_i (peer_adv_i.head.reserved),
      .cap_i      (peer_adv_i.head.cap),
      .pool_i     (peer_adv_i.head.pool),
      .return_i   (head_return),
      .take_i     (head_take_all),
      .eligible_o (head_ok),
      .free_o     (mirror_o.head.free),
      .shared_o   (mirror_o.head.shared),
      .pool_free_o(mirror_o.head.pool)
  );

  ag_credit_tx u_data_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (cold_start_i),
      .reserved_i (peer_adv_i.data.reserved),
      .cap_i      (peer_adv_i.data.cap),
      .pool_i     (peer_adv_i.data.pool),
      .return_i   (data_return),
      .take_i     (data_take_all),
      .eligible_o (data_ok),
      .free_o     (mirror_o.data.free),
      .shared_o   (mirror_o.data.shared),
      .pool_free_o(mirror_o.data.pool)
  );

  // CANDIDATES
  // With no room left the flit is about to close, so any message may be picked for the next one. A waiting
  // class that does not fit keeps its round robin picks for the next flit, and classes the round robin
  // holds back are no candidates.
  logic       can_pick;
  class_vec_t waiting;
  class_vec_t fits;
  class_vec_t wrr_open;
  class_vec_t candidate;

  assign can_pick = link_up_i && stage_open && !cold_start_i;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      waiting[c] = tx_valid_i[c] && credit_ok[c] && !((c == 32'(CLS_STREAM)) && stream_head.det);
      fits[c]    = (free_after == '0) || (slots_t'(tx_head[c].len) <= free_after);
    end
    candidate = waiting & fits & wrr_open & {NumClasses{can_pick}};
  end

  // OWED CREDITS
  // verilator lint_off UNUSEDSIGNAL
  link_credit_msg_t                                   stage_link;  // counts only
  // verilator lint_on UNUSEDSIGNAL
  logic                                               link_multi;
  logic                                               link_urgent;
  link_credit_msg_t                                   link_msg;
  logic             [NumCreditCodes-1:0][CreditW-1:0] link_count;
  logic                                               link_pick;
  logic                                               spare_take;  // a link pick is for spare room
  class_vec_t                                         rx_freed_head;
  class_vec_t                                         rx_freed_data;

  assign stage_link = link_credit_msg_t'(stage_msg_q);

  ag_credit_rx u_credit_rx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (cold_start_i),
      .head_reserved_i  (local_adv_i.head.reserved),
      .head_cap_i       (local_adv_i.head.cap),
      .data_reserved_i  (local_adv_i.data.reserved),
      .data_cap_i       (local_adv_i.data.cap),
      .freed_head_i     (rx_freed_head),
      .freed_data_i     (rx_freed_data),
      .hdr_valid_o      (hdr_credit_valid_o),
      .hdr_code_o       (hdr_credit_class_o),
      .hdr_count_o      (hdr_credit_count_o),
      .hdr_chosen_i     (hdr_credit_chosen_i),
      .hdr_take_i       (hdr_credit_take_i),
      .link_multi_o     (link_multi),
      .link_urgent_o    (link_urgent),
      .link_count_o     (link_count),
      .link_take_i      (link_pick),
      .link_spare_i     (spare_take),
      .link_pending_i   (stage_spare_q),
      .link_back_i      (stage_drop),
      .link_back_count_i(stage_link.count)
  );

  always_comb begin
    link_msg          = '0;
    link_msg.head.cls = ClassW'(CLS_LINK);
    link_msg.head.len = 3'd1;
    link_msg.op       = LINK_CREDIT;
    link_msg.count    = link_count;
  end

  // LINK CREDIT MESSAGE
  // It fills a flit tail that no waiting message fits, or goes early when one class owes half of its
  // advertisement. It never takes the slot a five-slot message needs to complete the flit.
  logic spare_room;
  logic tail_only;
  logic beat_aligned;
  logic spare_send;
  logic urgent_send;

  assign tail_only = (free_after != '0) && (free_after <= SpareSlotsMax);
  assign beat_aligned = free_after inside {slots_t'(5), slots_t'(10), slots_t'(15)};
  assign spare_room = tail_only && ((waiting & fits) == '0);
  assign spare_send = link_multi && spare_room;
  assign urgent_send  = link_urgent && (free_after != '0)
                        && !(beat_aligned && ((waiting & full_size) != '0));
  assign link_pick = can_pick && (spare_send || urgent_send);
  assign spare_take = !urgent_send;

  // STREAM CREDIT BANK
  // In deterministic mode the share tier keeps up to StreamBankDepth stream credits of each kind taken ahead,
  // so an accepted beat never waits for credit. A fill uses the take port of the mirrors in a cycle the
  // round robin leaves free, and goes ahead of it only when the bank holds less than a flit's share. Fills
  // that always went first would fall in the cycles after the kept slots are used, which are the cycles in
  // which the other classes can be picked, and halve their rate. Leaving the mode returns what is left once
  // no flagged beat needs it. The flush waits for a cycle without a link credit message, whose counts could
  // otherwise overflow the return sum.
  logic [StreamBankW-1:0] bank_d;
  logic                   fill_ok;
  logic                   wrr_wants;

  assign fill_ok = det_mode_i && link_up_i && !cold_start_i && (bank_q < StreamBankW'(StreamBankDepth))
                   && head_ok[CLS_STREAM] && data_ok[CLS_STREAM];
  assign wrr_wants = can_pick && !link_pick && (candidate != '0);
  assign bank_fill = fill_ok && (!wrr_wants || (bank_q < StreamBankW'(DetShareMax)));
  assign bank_flush = !det_mode_i && (bank_q != '0) && !stream_flagged && !rx_link_valid_i
                      && !cold_start_i;

  always_comb begin
    bank_d = bank_q + StreamBankW'(bank_fill) - StreamBankW'(direct_take);
    if (bank_flush || cold_start_i) begin
      bank_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else begin
      bank_q <= bank_d;
    end
  end

  assign stream_bank_o   = bank_q;
  assign stream_staged_o = stage_stream;

  // PICK ORDER
  // Link credit messages first, then the weighted round robin over data classes, with a low bank ahead of it.
  class_vec_t wrr_grant;
  logic       data_pick;

  assign data_pick  = wrr_wants && !bank_fill;
  assign data_take  = data_pick ? wrr_grant : '0;
  assign tx_ready_o = data_take | (class_vec_t'(direct_take) << CLS_STREAM);

  ag_wrr #(
      .Num    (NumClasses),
      .WeightW(4)
  ) u_wrr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (cold_start_i),
      .wait_i  (waiting),
      .req_i   (candidate),
      .weight_i(weight_i),
      .take_i  (data_pick),
      .open_o  (wrr_open),
      .grant_o (wrr_grant)
  );

  msg_t       data_msg;
  logic [2:0] data_len;

  always_comb begin
    data_msg = '0;
    data_len = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      data_msg = data_msg | (wrr_grant[c] ? tx_msg_i[c] : '0);
      data_len = data_len | (wrr_grant[c] ? tx_head[c].len : '0);
    end
  end

  // STAGE REGISTERS
  logic       stage_load;
  msg_t       stage_msg_d;
  logic [2:0] stage_len_d;
  logic       stage_spare_d;

  assign stage_load = link_pick || data_pick;
  assign stage_msg_d = link_pick ? msg_t'(link_msg) : data_msg;
  assign stage_len_d = link_pick ? 3'd1 : data_len;
  assign stage_spare_d = link_pick && spare_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_len_q   <= '0;
      stage_spare_q <= 1'b0;
    end else if (cold_start_i) begin
      stage_valid_q <= 1'b0;
      stage_len_q   <= '0;
      stage_spare_q <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q <= 1'b1;
      stage_len_q   <= stage_len_d;
      stage_spare_q <= stage_spare_d;
    end else if (stage_accept || stage_drop) begin
      stage_valid_q <= 1'b0;
      stage_spare_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_waiting_q <= 1'b0;
    end else begin
      data_waiting_q <= waiting != '0;
    end
  end

  // Message data is not reset, its valid is.
  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      stage_msg_q <= stage_msg_d;
    end
  end

  // RECEIVE BUFFER
  credit_count_t [NumClasses-1:0] rx_class_heads;
  // verilator lint_off UNUSEDSIGNAL
  credit_count_t [NumClasses-1:0] rx_class_data;  // covered for data classes only
  // verilator lint_on UNUSEDSIGNAL

  ag_rxbuf u_rxbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (cold_start_i),
      .wr_valid_i      (rx_msg_valid_i),
      .wr_msg_i        (rx_msg_i),
      .rd_class_ready_i(rx_class_ready_i),
      .rd_first_i      (rx_class_first_i),
      .rd_valid_o      (rx_valid_o),
      .rd_msg_o        (rx_msg_o),
      .freed_head_o    (rx_freed_head),
      .freed_data_o    (rx_freed_data),
      .head_used_o     (rxbuf_used_o),
      .data_used_o     (rxbuf_data_used_o),
      .class_heads_o   (rx_class_heads),
      .class_data_o    (rx_class_data),
      .overflow_o      (rxbuf_overflow_o)
  );

  assign rx_stream_held_o = rx_class_heads[CLS_STREAM] != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  msg_head_t pick_head;  // reserved bit not checked
  msg_head_t stage_head;
  // verilator lint_on UNUSEDSIGNAL

  assign pick_head  = msg_head_t'(pick_msg_o[$bits(msg_head_t)-1:0]);
  assign stage_head = msg_head_t'(stage_msg_q[$bits(msg_head_t)-1:0]);

  `AG_ASSERT(RxNoOverflow, !rxbuf_overflow_o)
  `AG_ASSERT(
      HdrCodeKnown,
      rx_credit_valid_i && rx_credit_count_i != '0 |-> 32'(rx_credit_class_i) < NumCreditCodes)
  `AG_ASSERT(LinkIsCredit, rx_link_valid_i |-> rx_link_i.op == LINK_CREDIT)
  `AG_ASSERT(DataTakeOnlyForData, (data_credit_take & ~DataClasses) == '0)
  `AG_ASSERT(PickOnlyWhenUp, pick_valid_o |-> link_up_i)
  `AG_ASSERT(PickFits, stage_accept |-> slots_t'(pick_head.len) <= pack_slots_free_i)
  `AG_ASSERT(LinkOnlyWhenOk, stage_accept && (pick_head.cls == CLS_LINK) |-> pack_link_ok_i)
  `AG_ASSERT(DropOnlySpare, stage_drop |-> pick_spare_o && link_staged)
  `AG_ASSERT(StageNotBesideKept, stage_accept |-> !direct_take && !pick_kept_o)
  // The packer applies its own copy of the transfer rule, and the two copies must agree every cycle. A drop
  // can come with a kept pick that is placed, so only a placed stage message is excluded.
  `AG_ASSERT(PlacedMatchesTransfer, pick_placed_i == (stage_accept || direct_take))
  `AG_ASSERT(DroppedNeverPlaced, stage_drop && !pick_kept_o |-> !pick_placed_i)
  `AG_ASSERT(KeptIsFlaggedStream, pick_kept_o |-> pick_head.cls == CLS_STREAM && stream_head.det)
  `AG_ASSERT(BankBound, bank_q <= StreamBankW'(StreamBankDepth))
  `AG_ASSERT(BankCoversDirect, direct_take |-> bank_q != '0)
  `AG_ASSERT(FillNotWithPick, !(bank_fill && data_pick))
  `AG_ASSERT(PickClass,
             stage_valid_q |-> (32'(stage_head.cls) < NumClasses) || (stage_head.cls == CLS_LINK))
  `AG_ASSERT(PickLenMatches, stage_valid_q |-> stage_head.len == stage_len_q)
  `AG_ASSERT(PickHeld, stage_valid_q && !stage_accept && !stage_drop && !cold_start_i |=> $stable
                       (stage_msg_q))
  `AG_ASSERT(NoPickWhileDown, !link_up_i |-> tx_ready_o == '0)
  `AG_ASSERT(ReadyOneHot, $onehot0(data_take))
  `AG_ASSERT(StreamOnePath, !(data_take[CLS_STREAM] && direct_take))
  `AG_ASSERT(ReadyNeedsValid, (tx_ready_o & ~tx_valid_i) == '0)
  `AG_ASSERT(StageLenKnown, stage_valid_q |-> stage_len_q inside {[3'd1 : 3'd5]})
  `AG_ASSERT(LinkNeedsRoom, link_pick |-> free_after != '0)
  `AG_ASSERT(SpareIsLink, stage_spare_q |-> stage_valid_q && stage_head.cls == CLS_LINK)
  `AG_ASSERT_KNOWN(PickValidKnown, pick_valid_o)
  `AG_ASSERT_KNOWN(TxReadyKnown, tx_ready_o)
  `AG_ASSERT_KNOWN(RxValidKnown, rx_valid_o)

  for (genvar c = 0; c < NumClasses; c++) begin : g_head_checks
    `AG_ASSERT(HeadClass, tx_valid_i[c] |-> 32'(tx_head[c].cls) == c)
    `AG_ASSERT(HeadLen, tx_valid_i[c] |-> tx_head[c].len inside {[3'd1 : 3'd5]})
    `AG_COVER(SharedHeadInUse, rx_class_heads[c] > local_adv_i.head.reserved[c])
    if (DataClasses[c]) begin : g_data
      `AG_COVER(SharedDataInUse, rx_class_data[c] > local_adv_i.data.reserved[c])
    end
    `AG_ASSERT(HeadHeld, tx_valid_i[c] && !tx_ready_o[c] && !cold_start_i |=> tx_valid_i[c])
  end

  `AG_COVER(LinkSpare, link_pick && spare_send)
  `AG_COVER(LinkUrgent, link_pick && urgent_send && !spare_send)
  `AG_COVER(SpareLinkDropped, stage_drop)
  `AG_COVER(PickForNextFlit, data_pick && free_after == '0)
  `AG_COVER(BackToBackSameClass, tx_ready_o != '0 && $past(tx_ready_o) == tx_ready_o)
  `AG_COVER(HeadCreditWithoutData, (tx_valid_i & needs_data & head_ok & ~data_ok) != '0)
  `AG_COVER(DirectBesideStage, direct_take && stage_valid_q)
  `AG_COVER(LinkWaitsForChoice, stage_shown && link_staged && !pack_link_ok_i)
  `AG_COVER(BankFlushed, bank_flush)
`endif

endmodule
