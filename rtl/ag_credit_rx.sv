// Credits owed to the far die, returned in flit headers and in link credit messages.
module ag_credit_rx
  import ag_pkg::*;
#(
    parameter int unsigned Classes        = NumClasses,
    parameter int unsigned Codes          = NumCreditCodes,
    parameter int unsigned FirstDataCode  = DataCodeBase,
    parameter int unsigned FirstDataClass = DataCodeClass,   // class of FirstDataCode
    parameter int unsigned CountW         = CreditCountW,
    parameter int unsigned MsgCountW      = CreditW,         // count field of a return
    parameter int unsigned Depth          = RxBufDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i, // cold start, nothing owed

    // LOCAL ADVERTISEMENT
    // verilator lint_off UNUSEDSIGNAL
    input logic [Classes-1:0][CountW-1:0] head_reserved_i,
    input logic [Classes-1:0][CountW-1:0] head_cap_i,
    input logic [Classes-1:0][CountW-1:0] data_reserved_i,
    input logic [Classes-1:0][CountW-1:0] data_cap_i,

    // FREED ENTRIES
    input logic [Classes-1:0] freed_head_i,  // a head entry of the class was read
    input logic [Classes-1:0] freed_data_i,  // only the classes with a data code are counted
    // verilator lint_on UNUSEDSIGNAL

    // HEADER RETURN
    output logic                         hdr_valid_o,
    output credit_code_t                 hdr_code_o,
    output logic         [MsgCountW-1:0] hdr_count_o,
    input  logic                         hdr_chosen_i,  // payload flit chosen, taken next cycle
    input  logic                         hdr_take_i,

    // LINK CREDIT MESSAGE
    output logic link_multi_o,  // two or more counters owed, an offer to keep
    output logic link_urgent_o,  // a counter owes half its advertisement
    output logic [Codes-1:0][MsgCountW-1:0] link_count_o,
    input logic link_take_i,
    input logic link_spare_i,  // the take is for spare room

    // DROPPED LINK MESSAGE
    input logic link_pending_i,  // a staged spare-room message can still drop
    input logic link_back_i,
    input logic [Codes-1:0][MsgCountW-1:0] link_back_count_i
);

  `include "ag_assert.svh"

  localparam int unsigned OwedW = CountW;
  localparam int unsigned TreeSize = 2 ** $clog2(Codes);

  typedef logic [OwedW-1:0] owed_t;
  typedef logic [MsgCountW-1:0] credit_t;
  typedef logic [Codes-1:0] code_vec_t;

  typedef struct packed {
    owed_t             count;
    logic [ClassW-1:0] cls;
  } owed_entry_t;

  localparam owed_t OwedMax = '1;
  localparam credit_t CountMax = '1;

  owed_t     [ Codes-1:0] owed_q;
  owed_t     [ Codes-1:0] owed_d;
  owed_t     [ Codes-1:0] half_q;  // urgency threshold per counter

  logic                   hdr_valid_q;
  logic      [ClassW-1:0] hdr_code_q;
  credit_t                hdr_count_q;
  logic                   kept_q;  // offer left out of a link message, held until taken
  logic                   multi_q;
  logic                   urgent_q;

  // OWED COUNTS
  // The header amount is taken from a count at least as large, because the header registers are held
  // invalid for a cycle after every decrease. A spare-room link message, or any link message in the cycle a
  // payload flit is chosen, leaves a valid offer owed, and that offer is then held unchanged until a header
  // takes it. An urgent message in any other cycle takes every count, and the offer lapses. While a
  // spare-room message is staged its counts can still come back, so the header registers are not loaded from
  // the owed counts until it has been placed or dropped.
  owed_t     [ Codes-1:0] avail;
  owed_t     [ Codes-1:0] held;
  owed_t     [ Codes-1:0] owed_base;
  owed_t     [ Codes-1:0] owed_back;
  credit_t   [ Codes-1:0] link_all;
  credit_t   [ Codes-1:0] link_rest;
  credit_t   [ Codes-1:0] link_count;
  code_vec_t              freed;
  logic                   hdr_taken;
  logic                   hdr_hold;
  logic                   keep_link;
  logic                   kept_d;
  logic                   hdr_valid_d;
  logic                   decrease;

  // A take while the header return is invalid carries nothing, so it changes nothing.
  assign hdr_taken = hdr_take_i && hdr_valid_q;
  assign hdr_hold  = hdr_valid_q && !hdr_taken;
  assign keep_link = hdr_hold && (link_spare_i || hdr_chosen_i);
  assign kept_d    = link_take_i ? keep_link : (hdr_hold && kept_q);
  assign decrease  = hdr_taken || link_take_i;

  // CODES
  // Data credits of classes 1, 3 and 5 travel with their head credits, so only three data counters exist.
  always_comb begin
    for (int unsigned k = 0; k < Codes; k++) begin
      freed[k] = (k < FirstDataCode) ? freed_head_i[k] : freed_data_i[k-FirstDataCode+FirstDataClass];
    end
  end

  // Both link counts are formed from registers, and the choice and the kind of pick only select between them.
  always_comb begin
    for (int unsigned c = 0; c < Codes; c++) begin
      avail[c] = owed_q[c];
      if (hdr_taken && 32'(hdr_code_q) == c) begin
        avail[c] = owed_q[c] - owed_t'(hdr_count_q);
      end
      held[c] = (hdr_hold && 32'(hdr_code_q) == c) ? owed_t'(hdr_count_q) : '0;
      link_all[c] = (avail[c] > owed_t'(CountMax)) ? CountMax : credit_t'(avail[c]);
      link_rest[c] = (avail[c] - held[c] > owed_t'(CountMax)) ? CountMax : credit_t'(avail[c] - held[c]);
      link_count[c] = keep_link ? link_rest[c] : link_all[c];

      owed_base[c] = avail[c];
      if (link_take_i) begin
        owed_base[c] = avail[c] - owed_t'(link_count[c]);
      end
      owed_back[c] = owed_base[c] + (link_back_i ? owed_t'(link_back_count_i[c]) : '0);
      owed_d[c] = owed_back[c];
      if (freed[c] && owed_back[c] != OwedMax) begin
        owed_d[c] = owed_back[c] + owed_t'(1);
      end
    end
  end

  // MOST OWED COUNTER
  // Pairwise tree, ties keep the lower code.
  owed_entry_t best;

  always_comb begin
    owed_entry_t [TreeSize-1:0] level;

    for (int unsigned i = 0; i < TreeSize; i++) begin
      level[i].cls   = ClassW'(i);
      level[i].count = (i < Codes) ? owed_q[i] : '0;
    end
    for (int unsigned step = 1; step < TreeSize; step = step * 2) begin
      for (int unsigned i = 0; i + step < TreeSize; i = i + 2 * step) begin
        if (level[i+step].count > level[i].count) begin
          level[i] = level[i+step];
        end
      end
    end
    best = level[0];
  end

  // LINK MESSAGE TRIGGERS
  // A spare-room message is flagged only where a header return will be on offer and not taken in its cycle,
  // so it always leaves an offer behind.
  code_vec_t owed_any;
  code_vec_t owed_high;

  always_comb begin
    for (int unsigned c = 0; c < Codes; c++) begin
      owed_any[c]  = owed_q[c] != '0;
      owed_high[c] = owed_any[c] && owed_q[c] >= half_q[c];
    end
  end

  // URGENCY THRESHOLDS
  owed_t [Codes-1:0] half_d;

  always_comb begin
    for (int unsigned k = 0; k < Codes; k++) begin
      if (k < FirstDataCode) begin
        half_d[k] = owed_t'(((CountW + 1)'(head_reserved_i[k])
                             + (CountW + 1)'(head_cap_i[k])) >> 1);
      end else begin
        half_d[k] = owed_t'(((CountW + 1)'(data_reserved_i[k-FirstDataCode+FirstDataClass])
                             + (CountW + 1)'(data_cap_i[k-FirstDataCode+FirstDataClass])) >> 1);
      end
    end
  end

  // HEADER RETURN
  logic hdr_load;

  assign hdr_load = !kept_d && !link_pending_i;

  always_comb begin
    if (kept_d) begin
      hdr_valid_d = 1'b1;
    end else if (link_pending_i) begin
      hdr_valid_d = hdr_hold && !link_take_i;
    end else begin
      hdr_valid_d = (best.count != '0) && !decrease;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= '0;
      half_q      <= '0;
      hdr_valid_q <= 1'b0;
      hdr_code_q  <= '0;
      hdr_count_q <= '0;
      kept_q      <= 1'b0;
      multi_q     <= 1'b0;
      urgent_q    <= 1'b0;
    end else begin
      half_q <= half_d;
      if (flush_i) begin
        owed_q      <= '0;
        hdr_valid_q <= 1'b0;
        hdr_code_q  <= '0;
        hdr_count_q <= '0;
        kept_q      <= 1'b0;
        multi_q     <= 1'b0;
        urgent_q    <= 1'b0;
      end else begin
        owed_q      <= owed_d;
        hdr_valid_q <= hdr_valid_d;
        kept_q      <= kept_d;
        if (hdr_load) begin
          hdr_code_q  <= best.cls;
          hdr_count_q <= (best.count > owed_t'(CountMax)) ? CountMax : credit_t'(best.count);
        end
        multi_q  <= ((owed_any & (owed_any - code_vec_t'(1))) != '0) && !decrease && hdr_valid_d && !hdr_chosen_i;
        urgent_q <= (owed_high != '0) && !decrease;
      end
    end
  end

  // OUTPUTS
  assign link_count_o  = link_count;
  assign hdr_valid_o   = hdr_valid_q;
  assign hdr_code_o    = hdr_code_q;
  assign hdr_count_o   = hdr_count_q;
  assign link_multi_o  = multi_q;
  assign link_urgent_o = urgent_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  owed_t                      hdr_owed;
  logic                       hdr_freed;
  logic  [ClassW+MsgCountW:0] hdr_word;

  assign hdr_word = {hdr_valid_q, hdr_code_q, hdr_count_q};

  always_comb begin
    hdr_owed  = '0;
    hdr_freed = 1'b0;
    for (int unsigned c = 0; c < Codes; c++) begin
      if (32'(hdr_code_q) == c) begin
        hdr_owed  = owed_q[c];
        hdr_freed = freed[c];
      end
    end
  end

  `AG_ASSERT(HdrWithinOwed, hdr_valid_o |-> hdr_owed >= owed_t'(hdr_count_q))
  `AG_ASSERT(HdrCodeInRange, hdr_valid_o |-> 32'(hdr_code_q) < Codes)
  `AG_ASSERT(HdrCountNonZero, hdr_valid_o |-> hdr_count_q != '0)
  `AG_ASSERT(FreedOneHot, $onehot0(freed_head_i))
  `AG_ASSERT(FreedDataWithHead, (freed_data_i & ~freed_head_i) == '0)
  `AG_ASSERT(LinkTakeOwes, link_take_i |-> owed_q != '0)
  `AG_ASSERT(ChosenThenTaken, hdr_chosen_i |=> hdr_take_i)
  `AG_ASSERT(OfferKeptOverLink, link_take_i && keep_link && !flush_i |=> $stable(hdr_word))
  `AG_ASSERT(OfferKeptUntilTaken, kept_q && hdr_hold && !link_take_i && !flush_i |=> $stable
                                  (hdr_word))
  `AG_ASSERT(OfferLapsesOverLink, link_take_i && !keep_link |=> !hdr_valid_o)
  `AG_ASSERT(SpareLeavesOffer, link_multi_o |-> hdr_valid_o && !hdr_take_i)
  `AG_ASSERT(SpareTakeKeeps, link_take_i && link_spare_i |-> keep_link && link_count != '0)
  `AG_ASSERT(NoOfferWhilePending,
             link_pending_i && !hdr_taken && !link_take_i && !flush_i |=> $stable(hdr_word))
  `AG_ASSERT(PendingTakeEmpties, link_pending_i && hdr_taken |=> !hdr_valid_o)
  `AG_ASSERT_KNOWN(HdrValidKnown, hdr_valid_o)
  `AG_ASSERT_KNOWN(TakeKnown, {hdr_take_i, link_take_i})

  for (genvar c = 0; c < Codes; c++) begin : g_code_checks
    `AG_ASSERT(OwedNoSaturate, freed[c] |-> owed_back[c] != OwedMax)
    `AG_ASSERT(OwedWithinStore, owed_q[c] <= owed_t'(Depth))
  end

  `AG_COVER(HdrAndLinkSameCycle, hdr_taken && link_take_i)
  `AG_COVER(TakeWhileInvalid, hdr_take_i && !hdr_valid_o)
  `AG_COVER(HdrTakeWithFree, hdr_taken && hdr_freed)
  `AG_COVER(UrgentRaised, urgent_q)
  `AG_COVER(LinkWhileOffered, link_take_i && keep_link && !hdr_chosen_i)
  `AG_COVER(LinkBesideChosen, link_take_i && keep_link && hdr_chosen_i)
  `AG_COVER(UrgentOverKept, link_take_i && kept_q && !keep_link)
  `AG_COVER(OfferHeldPending, link_pending_i && hdr_valid_o && !hdr_take_i)
  `AG_COVER(TakeWhilePending, link_pending_i && hdr_taken)
  `AG_COVER(LinkBackWithTake, link_back_i && link_take_i)
`endif

endmodule
