// Deframing, header decode, CRC check and the verdict on every received flit.
module ag_flit_recv
  import ag_pkg::*;
#(
    parameter int unsigned NumBufs = 3,
    parameter int unsigned BufIdxW = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [StampW-1:0] time_i,
    input logic              flit_en_i,
    input logic              up_flag_i,
    input logic              cold_start_i,
    input logic [  SeqW-1:0] expected_seq_i,

    // BEATS FROM AG_LANE
    input logic [BeatW-1:0] rx_beat_i,
    input logic             rx_beat_valid_i,
    input logic             rx_beat_sof_i,
    input logic             rx_flit_arrive_i,
    input logic             rx_flit_mode_i,    // the lanes take the peer's flits

    // FLIT BUFFERS
    input  logic [ NumBufs-1:0]      buf_free_i,
    output logic                     wr_valid_o,
    output logic [ BufIdxW-1:0]      wr_buf_o,
    output logic [         1:0]      wr_beat_o,
    output logic [ NumBufs-1:0]      claim_o,
    output logic [ NumBufs-1:0]      release_o,
    output logic                     drain_valid_o,
    output logic [ BufIdxW-1:0]      drain_buf_o,
    output logic [NumSlots-1:0]      drain_heads_o,
    output logic [NumSlots-1:0][2:0] drain_len_o,

    // VERDICT
    output logic                    ctrl_rx_valid_o,
    output ctrl_msg_t               ctrl_rx_o,
    output logic      [ StampW-1:0] ctrl_rx_stamp_o,
    output logic                    rx_credit_valid_o,
    output logic      [ ClassW-1:0] rx_credit_class_o,
    output logic      [CreditW-1:0] rx_credit_count_o,
    output logic                    rx_crc_err_o,
    output logic                    rx_up_flag_o,
    output logic                    rx_hdr_valid_o,
    output flit_hdr_t               rx_hdr_o
);

  `include "ag_assert.svh"

  localparam int unsigned CrcW = 32;
  localparam int unsigned HalfBytes = Crc0Byte;
  localparam int unsigned CrcOffset = BeatW - CrcW;
  localparam int unsigned ErrCountW = 3;
  localparam int unsigned LenW = 3;

  typedef logic [NumSlots-1:0][LenW-1:0] lengths_t;

  // SLOT MAP DECODE
  // Heads, their run lengths and the map's own rules: no unknown code, a body only after a head or body,
  // and at most five slots per message.
  function automatic logic map_well_formed(input slot_code_e [NumSlots-1:0] code);
    logic well_formed;
    well_formed = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (code[s] == slot_code_e'(2'd3)) begin
        well_formed = 1'b0;
      end
      if (code[s] == SLOT_BODY) begin
        if (s == 0) begin
          well_formed = 1'b0;
        end else if (code[s-1] == SLOT_EMPTY) begin
          well_formed = 1'b0;
        end
        if (s >= MaxMsgSlots) begin
          if ((code[s-1] == SLOT_BODY) && (code[s-2] == SLOT_BODY) &&
              (code[s-3] == SLOT_BODY) && (code[s-4] == SLOT_BODY)) begin
            well_formed = 1'b0;
          end
        end
      end
    end
    return well_formed;
  endfunction

  function automatic logic [NumSlots-1:0] map_heads(input slot_code_e [NumSlots-1:0] code);
    logic [NumSlots-1:0] heads;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      heads[s] = (code[s] == SLOT_HEAD);
    end
    return heads;
  endfunction

  function automatic lengths_t map_lengths(input slot_code_e [NumSlots-1:0] code);
    lengths_t lengths;
    logic     run;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      lengths[s] = '0;
      if (code[s] == SLOT_HEAD) begin
        lengths[s] = 3'd1;
        run = 1'b1;
        for (int unsigned k = 1; k < MaxMsgSlots; k++) begin
          if (s + k < NumSlots) begin
            run = run && (code[s+k] == SLOT_BODY);
            lengths[s] = lengths[s] + LenW'(run);
          end
        end
      end
    end
    return lengths;
  endfunction

  // Payload messages carry a traffic class at a length it uses, or a one-slot link credit message. A class
  // at a length it never uses comes only from a broken peer, and it must be dropped here because the
  // receive buffer and the ports size their data by class.
  function automatic logic head_allowed(input logic [ClassW-1:0] cls, input logic [LenW-1:0] len,
                                        input logic [7:0] op, input logic [LenW-1:0] length);
    logic len_ok;
    if (cls < ClassW'(NumClasses)) begin
      if (AlwaysDataClasses[cls]) begin
        len_ok = (len == LenData);
      end else if (DataClasses[cls]) begin
        len_ok = (len == LenAddr) || (len == LenData);
      end else begin
        len_ok = (len == LenAddr);
      end
    end else begin
      len_ok = (cls == CLS_LINK) && (op == LINK_CREDIT) && (len == LenAddr);
    end
    return len_ok && (len == length);
  endfunction

  // control flits carry one link operation in slot 0
  function automatic logic control_allowed(input logic [ClassW-1:0] cls, input logic [LenW-1:0] len,
                                           input logic [7:0] op);
    return (cls == CLS_LINK) && (len == LenAddr) && link_control_op(op);
  endfunction

  // SIGNALS
  logic                         open_q;  // a flit has started and awaits more beats
  logic       [            1:0] index_q;
  logic                         drop_q;  // no buffer was free for the open flit
  logic                         held_q;  // the open flit holds a buffer
  logic                         flush_q;  // a cold start caught the open flit
  logic       [    BufIdxW-1:0] buf_q;
  logic                         start;
  logic                         follow;
  logic                         truncate;
  logic                         overrun;
  logic       [    BufIdxW-1:0] alloc_buf;
  logic                         alloc_ok;
  logic                         take;
  flit_hdr_t                    beat_hdr;
  logic                         needs_buf;
  logic                         holds_buf;
  logic       [            1:0] beat_index;
  logic       [    BufIdxW-1:0] beat_buf;
  logic                         beat_flush;

  logic       [     StampW-1:0] arrive_stamp_q;
  logic                         arrive_pend_q;
  logic                         flit_en_q;
  logic                         lanes_on_q;
  logic                         cut_q;
  logic                         cut;
  logic                         sof_seen;
  logic       [     StampW-1:0] sof_stamp;

  // verilator lint_off UNUSEDSIGNAL
  slot_map_t                    beat_map;  // reserved bit ignored
  // verilator lint_on UNUSEDSIGNAL
  flit_kind_e                   meta_kind_q;
  logic       [       SeqW-1:0] meta_seq_q;
  flit_hdr_t                    meta_hdr_q;
  logic       [     ClassW-1:0] meta_credit_class_q;
  logic       [    CreditW-1:0] meta_credit_count_q;
  logic                         meta_map_ok_q;
  logic       [   NumSlots-1:0] meta_heads_q;
  lengths_t                     meta_len_q;
  logic       [      SlotW-1:0] meta_slot0_q;
  logic                         meta_up_q;
  logic       [     StampW-1:0] meta_stamp_q;
  logic       [   NumSlots-1:0] cur_heads;
  lengths_t                     cur_len;
  logic       [   NumSlots-1:0] head_bad;
  logic                         heads_bad_q;

  logic       [8*BeatBytes-1:0] tree_data;
  logic       [       CrcW-1:0] tree_part;
  logic                         tree_valid_q;
  logic       [            1:0] tree_index_q;
  logic       [    BufIdxW-1:0] tree_buf_q;
  logic                         tree_held_q;
  logic                         tree_flush_q;
  logic       [       CrcW-1:0] tree_part_q;
  logic       [       CrcW-1:0] tree_field_q;
  logic       [       CrcW-1:0] tree_rewound;
  logic       [       CrcW-1:0] preset_shifted;
  logic       [       CrcW-1:0] half_crc;
  logic       [       CrcW-1:0] acc_q;
  logic                         crc0_ok_q;

  logic                         verdict;
  logic                         live;  // a verdict that may act on the flit
  logic                         crc_ok;
  logic                         form_ok;
  logic                         good;
  logic                         accept;
  logic                         drain;
  logic       [            1:0] errors;
  logic       [  ErrCountW-1:0] err_count_q;
  logic       [  ErrCountW-1:0] err_total;

  logic                         ctrl_valid_q;
  ctrl_msg_t                    ctrl_q;
  logic       [     StampW-1:0] ctrl_stamp_q;
  logic                         credit_valid_q;
  logic       [     ClassW-1:0] credit_class_q;
  logic       [    CreditW-1:0] credit_count_q;
  logic                         crc_err_q;
  logic                         up_q;
  logic                         taken;
  logic                         hdr_valid_q;
  flit_hdr_t                    hdr_q;

  // FRAMING
  // Only payload flits take a buffer, as idle and control flits have nothing to extract. A start of flit
  // before beat 3 drops the unfinished flit. A payload flit that finds every buffer busy is dropped whole and
  // counted with the CRC errors.
  //
  // A cold start frees every buffer, but a flit it catches still needs its verdict for the CRC count. Such a
  // flit runs on without a buffer, flagged as flushed, and its verdict counts an error and does nothing else.
  // A start in the cold start cycle claims no buffer, as the flush would lose the claim.
  always_comb begin
    alloc_ok  = |buf_free_i;
    alloc_buf = '0;
    for (int unsigned b = NumBufs; b > 0; b--) begin
      if (buf_free_i[b-1]) begin
        alloc_buf = BufIdxW'(b - 1);
      end
    end
  end

  assign start      = rx_beat_valid_i && rx_beat_sof_i;
  assign follow     = rx_beat_valid_i && !rx_beat_sof_i && open_q;
  assign truncate   = start && open_q && !drop_q;
  assign beat_hdr   = flit_hdr_t'(rx_beat_i[8*HdrByte+:32]);
  assign needs_buf  = (beat_hdr.kind == FLIT_PAYLOAD) && !cold_start_i;
  assign overrun    = start && needs_buf && !alloc_ok;
  assign take       = (start && !overrun) || (follow && !drop_q);
  assign holds_buf  = start ? needs_buf : held_q && !cold_start_i;
  assign beat_index = start ? 2'd0 : index_q + 2'd1;
  assign beat_buf   = start ? alloc_buf : buf_q;
  assign beat_flush = cold_start_i || (!start && flush_q);

  // A flit still open once the lanes have stopped taking flits was cut short by either die, and it is
  // dropped without a count. The last beat can come in the cycle the flit mode falls, so this acts a cycle
  // later.
  assign cut        = cut_q && open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      index_q <= '0;
      drop_q  <= 1'b0;
      held_q  <= 1'b0;
      buf_q   <= '0;
      flush_q <= 1'b0;
    end else begin
      if (start) begin
        open_q  <= 1'b1;
        index_q <= 2'd0;
        drop_q  <= overrun;
        held_q  <= needs_buf && alloc_ok;
        buf_q   <= alloc_buf;
        flush_q <= 1'b0;
      end else if (follow) begin
        open_q  <= (index_q != 2'd2);
        index_q <= index_q + 2'd1;
      end else if (cut) begin
        open_q <= 1'b0;
        drop_q <= 1'b0;
        held_q <= 1'b0;
      end
      if (cold_start_i) begin
        held_q  <= 1'b0;
        flush_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_on_q <= 1'b0;
      cut_q      <= 1'b0;
    end else begin
      lanes_on_q <= rx_flit_mode_i;
      cut_q      <= lanes_on_q && !rx_flit_mode_i;
    end
  end

  assign wr_valid_o = take && holds_buf;
  assign wr_buf_o   = beat_buf;
  assign wr_beat_o  = beat_index;

  always_comb begin
    claim_o = '0;
    if (start && needs_buf && alloc_ok) begin
      claim_o[alloc_buf] = 1'b1;
    end
  end

  // ARRIVAL STAMP
  // The arrive pulse comes with its own start of flit at x16 and up to four cycles ahead of it at x8 and
  // x4, never with the start of the flit before. A pulse in the start cycle therefore wins over a pending
  // one, which keeps a pulse left without its beat (a flit cut by a lane restart) from shifting every
  // later stamp by a flit.
  assign sof_seen  = rx_beat_valid_i && rx_beat_sof_i;
  assign sof_stamp = (arrive_pend_q && !rx_flit_arrive_i) ? arrive_stamp_q : time_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_en_q <= 1'b0;
    end else begin
      flit_en_q <= flit_en_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_stamp_q <= '0;
      arrive_pend_q  <= 1'b0;
    end else begin
      if (rx_flit_arrive_i) begin
        arrive_stamp_q <= time_i;
      end
      // A flit whose first word arrived as flits were switched off never brings its first beat. The
      // peer's flits can arrive before this die switches flits on, so the pairing runs while they are off.
      if (flit_en_q && !flit_en_i) begin
        arrive_pend_q <= 1'b0;
      end else if (sof_seen) begin
        arrive_pend_q <= 1'b0;
      end else if (rx_flit_arrive_i) begin
        arrive_pend_q <= 1'b1;
      end
    end
  end

  // HEADER AND MAP AT BEAT 0
  assign beat_map  = slot_map_t'(rx_beat_i[8*SlotMapByte+:32]);
  assign cur_heads = (beat_index == 2'd0) ? map_heads(beat_map.slot) : meta_heads_q;
  assign cur_len   = (beat_index == 2'd0) ? map_lengths(beat_map.slot) : meta_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_kind_q         <= FLIT_IDLE;
      meta_seq_q          <= '0;
      meta_hdr_q          <= '0;
      meta_credit_class_q <= '0;
      meta_credit_count_q <= '0;
      meta_map_ok_q       <= 1'b0;
      meta_heads_q        <= '0;
      meta_len_q          <= '0;
      meta_slot0_q        <= '0;
      meta_up_q           <= 1'b0;
      meta_stamp_q        <= '0;
    end else if (take && (beat_index == 2'd0)) begin
      meta_kind_q         <= beat_hdr.kind;
      meta_seq_q          <= beat_hdr.seq;
      meta_hdr_q          <= beat_hdr;
      meta_credit_class_q <= beat_hdr.credit_class;
      meta_credit_count_q <= beat_hdr.credit_count;
      meta_map_ok_q       <= map_well_formed(beat_map.slot);
      meta_heads_q        <= cur_heads;
      meta_len_q          <= cur_len;
      meta_slot0_q        <= rx_beat_i[8*slot_byte(0, 0)+:SlotW];
      meta_up_q           <= beat_map.up;
      meta_stamp_q        <= sof_stamp;
    end
  end

  // MESSAGE HEADS
  // Each head is checked in the beat that carries its first two bytes.
  for (genvar s = 0; s < NumSlots; s++) begin : g_head
    localparam int unsigned HeadByte = slot_byte(s, 0);
    localparam int unsigned OpByte = slot_byte(s, 1);
    localparam int unsigned HeadBeat = HeadByte / BeatBytes;
    logic [ClassW-1:0] cls;
    logic [  LenW-1:0] len;
    logic [       7:0] op;
    assign cls = rx_beat_i[8*(HeadByte%BeatBytes)+:ClassW];
    assign len = rx_beat_i[8*(HeadByte%BeatBytes)+ClassW+:LenW];
    assign op = rx_beat_i[8*(OpByte%BeatBytes)+:8];
    assign head_bad[s] = take && (beat_index == 2'(HeadBeat)) && cur_heads[s] && !head_allowed(
        cls, len, op, cur_len[s]
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_bad_q <= 1'b0;
    end else if (take) begin
      heads_bad_q <= ((beat_index != 2'd0) && heads_bad_q) || (|head_bad);
    end
  end

  // CRC TREE
  // One tree serves every beat. An odd beat is the tail of its half, so its result is rewound by one beat
  // of zeros afterwards, and its CRC field is masked out of the tree.
  always_comb begin
    tree_data = rx_beat_i;
    if (beat_index[0]) begin
      tree_data[CrcOffset+:CrcW] = '0;
    end
  end

  ag_crc32_part #(
      .RangeBytes(HalfBytes),
      .FirstByte (0),
      .Bytes     (BeatBytes)
  ) u_crc_tree (
      .data_i(tree_data),
      .part_o(tree_part)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= 1'b0;
      tree_index_q <= '0;
      tree_buf_q   <= '0;
      tree_held_q  <= 1'b0;
      tree_flush_q <= 1'b0;
      tree_part_q  <= '0;
      tree_field_q <= '0;
    end else begin
      tree_valid_q <= take;
      tree_index_q <= beat_index;
      tree_buf_q   <= beat_buf;
      tree_held_q  <= holds_buf;
      tree_flush_q <= beat_flush;
      tree_part_q  <= tree_part;
      tree_field_q <= rx_beat_i[CrcOffset+:CrcW];
    end
  end

  ag_crc32_shift #(
      .Shift(-8 * int'(BeatBytes))
  ) u_crc_rewind (
      .state_i(tree_part_q),
      .state_o(tree_rewound)
  );

  ag_crc32_shift #(
      .Shift(8 * HalfBytes)
  ) u_crc_preset (
      .state_i('1),
      .state_o(preset_shifted)
  );

  assign half_crc = acc_q ^ tree_rewound ^ ~preset_shifted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q     <= '0;
      crc0_ok_q <= 1'b0;
    end else if (tree_valid_q) begin
      if (!tree_index_q[0]) begin
        acc_q <= tree_part_q;
      end
      if (tree_index_q == 2'd1) begin
        crc0_ok_q <= (half_crc == tree_field_q);
      end
    end
  end

  // VERDICT
  // Every verdict counts its errors. Only a flit clear of any cold start may act on its verdict.
  assign verdict = tree_valid_q && (tree_index_q == 2'd3);
  assign live    = verdict && !cold_start_i && !tree_flush_q;
  assign crc_ok  = crc0_ok_q && (half_crc == tree_field_q);

  always_comb begin
    form_ok = meta_map_ok_q;
    case (meta_kind_q)
      FLIT_PAYLOAD: begin
        form_ok = form_ok && !heads_bad_q;
        if (meta_credit_count_q != '0) begin
          form_ok = form_ok && (meta_credit_class_q < ClassW'(NumCreditCodes));
        end
      end
      FLIT_CONTROL: begin
        form_ok = form_ok && meta_heads_q[0] && (meta_len_q[0] == 3'd1) && control_allowed(
            meta_slot0_q[ClassW-1:0], meta_slot0_q[ClassW+:LenW], meta_slot0_q[15:8]);
      end
      FLIT_IDLE: form_ok = form_ok;
      default:   form_ok = 1'b0;
    endcase
  end

  // Only a good flit with the up flag, while the own up flag is set, is judged by the replay rules. A payload
  // flit is accepted only with the expected sequence, so duplicates and flits after a gap are dropped with
  // their messages and credit return.
  assign good = crc_ok && form_ok;
  assign taken = live && good && meta_up_q && up_flag_i;
  assign accept = taken && (meta_kind_q == FLIT_PAYLOAD) && (meta_seq_q == expected_seq_i);
  assign drain = accept && (meta_heads_q != '0);

  assign drain_valid_o = drain;
  assign drain_buf_o = tree_buf_q;
  assign drain_heads_o = meta_heads_q;
  assign drain_len_o = meta_len_q;

  always_comb begin
    release_o = '0;
    if (verdict && tree_held_q && !drain) begin
      release_o[tree_buf_q] = 1'b1;
    end
    if (truncate && held_q) begin
      release_o[buf_q] = 1'b1;
    end
    if (cut && held_q) begin
      release_o[buf_q] = 1'b1;
    end
    if (cold_start_i) begin
      release_o = '1;
    end
  end

  // ERRORS
  // Up to three errors can meet in one cycle, so they queue and leave one pulse per cycle.
  assign errors    = 2'(verdict && !good) + 2'(truncate) + 2'(overrun);
  assign err_total = err_count_q + ErrCountW'(errors);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_count_q <= '0;
      crc_err_q   <= 1'b0;
    end else begin
      crc_err_q   <= (err_total != '0);
      err_count_q <= (err_total != '0) ? err_total - 1'b1 : '0;
    end
  end

  // RESULTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_valid_q   <= 1'b0;
      ctrl_q         <= '0;
      ctrl_stamp_q   <= '0;
      credit_valid_q <= 1'b0;
      credit_class_q <= '0;
      credit_count_q <= '0;
      up_q           <= 1'b0;
      hdr_valid_q    <= 1'b0;
      hdr_q          <= '0;
    end else begin
      ctrl_valid_q   <= live && good && (meta_kind_q == FLIT_CONTROL);
      credit_valid_q <= accept && (meta_credit_count_q != '0);
      up_q           <= live && good && meta_up_q;
      hdr_valid_q    <= taken;
      if (live && good) begin
        ctrl_q         <= ctrl_msg_t'(meta_slot0_q);
        ctrl_stamp_q   <= meta_stamp_q;
        credit_class_q <= meta_credit_class_q;
        credit_count_q <= meta_credit_count_q;
      end
      // the transmit side reads the ack fields of every good flit with the up flag, taken or not
      if (live && good && meta_up_q) begin
        hdr_q <= meta_hdr_q;
      end
    end
  end

  assign ctrl_rx_valid_o   = ctrl_valid_q;
  assign ctrl_rx_o         = ctrl_q;
  assign ctrl_rx_stamp_o   = ctrl_stamp_q;
  assign rx_credit_valid_o = credit_valid_q;
  assign rx_credit_class_o = credit_class_q;
  assign rx_credit_count_o = credit_count_q;
  assign rx_crc_err_o      = crc_err_q;
  assign rx_up_flag_o      = up_q;
  assign rx_hdr_valid_o    = hdr_valid_q;
  assign rx_hdr_o          = hdr_q;

  // ASSERTIONS
  // The lanes may still deliver the tail of a flit in the cycles after flits were switched off. A second
  // arrival before the first beat is legal: the peer's lanes can stop between the two as it resets.
  `AG_ASSERT(ArriveBeforeStart,
             flit_en_i && rx_beat_valid_i && rx_beat_sof_i |-> arrive_pend_q || rx_flit_arrive_i)

  `AG_ASSERT(ClaimFree, (claim_o & ~buf_free_i) == '0)
  `AG_ASSERT(WriteOwnBuffer, wr_valid_o && !start |-> !buf_free_i[wr_buf_o])
  `AG_ASSERT(DrainHeldBuffer, drain_valid_o |-> tree_held_q)
  `AG_ASSERT(ErrorQueueBounded, err_count_q != '1)
  `AG_ASSERT_KNOWN(ErrKnown, rx_crc_err_o)
  `AG_ASSERT_KNOWN(CtrlValidKnown, ctrl_rx_valid_o)
  `AG_ASSERT_KNOWN(CreditValidKnown, rx_credit_valid_o)
  `AG_COVER(TruncateSeen, truncate)
  `AG_ASSERT(NoBeatAfterCut, cut_q |-> !rx_beat_valid_i)
  `AG_COVER(CutSeen, cut)
  // The sender's pacing keeps at most one message a cycle flowing into extraction, so a payload flit always
  // finds a free buffer. Without the up flag nothing is drained and every buffer is released at its verdict.
  `AG_ASSERT(PacingKeepsBuffers, !overrun)
  `AG_COVER(BadCrc, verdict && !crc_ok)
  `AG_COVER(BadForm, verdict && crc_ok && !form_ok)
  // cold start
  `AG_ASSERT(NoBufferAtColdStart, cold_start_i |-> !wr_valid_o && (claim_o == '0))
  `AG_ASSERT(FlushedWritesNothing, take && beat_flush |-> !wr_valid_o && (claim_o == '0))
  `AG_ASSERT(FlushedHoldsNothing, flush_q |-> !held_q)
  `AG_ASSERT(FlushedVerdictHoldsNothing, verdict && tree_flush_q |-> !tree_held_q)
  `AG_ASSERT(FlushedNotTaken,
             verdict && (tree_flush_q || cold_start_i) |-> !taken && !drain_valid_o)
  `AG_ASSERT(FlushedNoResults, ($past(verdict && (tree_flush_q || cold_start_i))
             |-> !ctrl_rx_valid_o && !rx_credit_valid_o && !rx_up_flag_o && !rx_hdr_valid_o))
  `AG_COVER(FlushedBadCrc, verdict && tree_flush_q && !crc_ok)
  `AG_COVER(ColdStartVerdict, verdict && cold_start_i)
  `AG_COVER(OutOfSequence, taken && (meta_kind_q == FLIT_PAYLOAD) && (meta_seq_q != expected_seq_i))

endmodule
