// Proof harness of ag_replay: sender and receiver on a channel that drops flits, headers and nak words.
module ag_fv_replay
  import ag_pkg::*;
#(
    parameter int unsigned SeqWidth = 4,
    parameter int unsigned Window   = 4,
    parameter int unsigned Rtt      = 12,
    parameter int unsigned NakTimer = 24,
    parameter int unsigned Timeout  = 48,
    parameter int unsigned Bound    = 40,
    parameter bit          Progress = 1'b0,  // also prove the bound
    parameter bit          Steady   = 1'b0   // a flit choice every 4 cycles on each side
) (
    input logic clk_i,
    input logic choose_send_i,  // flit choices, 4 to 8 cycles apart on each side
    input logic choose_recv_i,
    input logic new_i,  // a new flit is waiting
    input logic plan_nak_i,  // the lanes plan a requested nak word, at the latest 2 cycles on
    input logic lossy_i,  // the channel may drop, until this falls for good
    input logic drop_flit_i,
    input logic drop_hdr_i,
    input logic drop_nak_i
);

  // The tag of a flit counts new flits one bit beyond the sequence, so a flit of the previous pass of the
  // sequence numbers carries a different tag. Each beat holds its index and the tag.
  localparam int unsigned TagW = SeqWidth + 1;
  localparam int unsigned BeatWidth = TagW + 2;
  localparam int unsigned SlotW = $clog2(Window);
  localparam int unsigned WaitW = $clog2(Bound + 2);

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [SlotW-1:0] slot_t;

  // RESET IN THE FIRST CYCLE
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // SENDER
  seq_t send_next_seq;
  seq_t send_idle_seq;
  logic send_up;
  logic send_new_ok;
  logic send_replay_valid;
  logic [FlitBeats-1:0][BeatWidth-1:0] send_replay_flit;
  ack_kind_e send_ack_kind;
  seq_t send_ack_seq;
  seq_t send_expected;
  logic take_new;
  logic take_replay;
  logic store_valid;
  logic [1:0] store_beat_q;
  logic [2:0] store_left_q;
  tag_t store_tag_q;
  logic nak_word_q;
  seq_t nak_word_seq_q;
  logic b2a_valid_q;
  flit_hdr_t b2a_hdr_q;

  ag_replay #(
      .SeqWidth (SeqWidth),
      .Window   (Window),
      .BeatWidth(BeatWidth)
  ) u_send (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .up_flag_i          (1'b1),
      .link_up_i          (1'b1),
      .cold_start_i       (1'b0),
      .peer_expected_seq_i('0),
      .rtt_i              (16'(Rtt)),
      .replay_timeout_i   (16'(Timeout)),
      .replay_limit_i     (8'd0),
      .nak_timer_i        (16'(NakTimer)),
      .tx_next_seq_o      (send_next_seq),
      .tx_idle_seq_o      (send_idle_seq),
      .tx_up_o            (send_up),
      .tx_new_ok_o        (send_new_ok),
      .tx_new_take_i      (take_new),
      .tx_new_stream_i    (2'd0),
      .tx_new_coh_i       (4'd0),
      .store_valid_i      (store_valid),
      .store_beat_i       (store_beat_q),
      .store_data_i       ({store_beat_q, store_tag_q}),
      .replay_valid_o     (send_replay_valid),
      .replay_flit_o      (send_replay_flit),
      .replay_take_i      (take_replay),
      .ack_kind_o         (send_ack_kind),
      .ack_seq_o          (send_ack_seq),
      .rx_expected_seq_o  (send_expected),
      .rx_hdr_valid_i     (b2a_valid_q),
      .rx_ack_valid_i     (b2a_valid_q),
      .rx_hdr_i           (b2a_hdr_q),
      .rx_nak_valid_i     (nak_word_q),
      .rx_nak_seq_i       (nak_word_seq_q),
      .tx_nak_req_o       (),
      .tx_nak_cancel_o    (),
      .tx_nak_seq_o       (),
      .tx_nak_sent_i      (1'b0),
      .retrain_o          (),
      .cnt_nak_o          (),
      .cnt_replay_o       (),
      .cnt_timeout_o      (),
      .drop_stream_o      (),
      .drop_coh_o         ()
  );

  // RECEIVER
  logic a2b_valid_q;
  flit_hdr_t a2b_hdr_q;
  tag_t a2b_tag_q;
  seq_t recv_idle_seq;
  logic recv_up;
  ack_kind_e recv_ack_kind;
  seq_t recv_ack_seq;
  seq_t recv_expected;
  logic nak_req;
  logic nak_cancel;
  seq_t nak_seq;
  logic nak_sent_q;

  ag_replay #(
      .SeqWidth (SeqWidth),
      .Window   (Window),
      .BeatWidth(BeatWidth)
  ) u_recv (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .up_flag_i          (1'b1),
      .link_up_i          (1'b1),
      .cold_start_i       (1'b0),
      .peer_expected_seq_i('0),
      .rtt_i              (16'(Rtt)),
      .replay_timeout_i   (16'(Timeout)),
      .replay_limit_i     (8'd0),
      .nak_timer_i        (16'(NakTimer)),
      .tx_next_seq_o      (),
      .tx_idle_seq_o      (recv_idle_seq),
      .tx_up_o            (recv_up),
      .tx_new_ok_o        (),
      .tx_new_take_i      (1'b0),
      .tx_new_stream_i    (2'd0),
      .tx_new_coh_i       (4'd0),
      .store_valid_i      (1'b0),
      .store_beat_i       (2'd0),
      .store_data_i       ('0),
      .replay_valid_o     (),
      .replay_flit_o      (),
      .replay_take_i      (1'b0),
      .ack_kind_o         (recv_ack_kind),
      .ack_seq_o          (recv_ack_seq),
      .rx_expected_seq_o  (recv_expected),
      .rx_hdr_valid_i     (a2b_valid_q),
      .rx_ack_valid_i     (a2b_valid_q),
      .rx_hdr_i           (a2b_hdr_q),
      .rx_nak_valid_i     (1'b0),
      .rx_nak_seq_i       ('0),
      .tx_nak_req_o       (nak_req),
      .tx_nak_cancel_o    (nak_cancel),
      .tx_nak_seq_o       (nak_seq),
      .tx_nak_sent_i      (nak_sent_q),
      .retrain_o          (),
      .cnt_nak_o          (),
      .cnt_replay_o       (),
      .cnt_timeout_o      (),
      .drop_stream_o      (),
      .drop_coh_o         ()
  );

  // CHANNEL
  logic lossy_q;
  logic lossy;

  assign lossy = lossy_q && lossy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lossy_q <= 1'b1;
    end else begin
      lossy_q <= lossy;
    end
  end

  // SEND PATH
  // A choice sends a staged resent flit first, else a new flit when one waits and the sender allows it, else
  // an idle flit with the next sequence to send. Payload waits for the up flag of sent flits, and the ack
  // kind is 0 without it. A new flit is stored in the four cycles after its take.
  logic [2:0] since_send_q;
  logic choose_send;
  tag_t sent_count_q;
  flit_hdr_t sent_hdr;
  tag_t sent_tag;

  assign choose_send = (since_send_q >= 3'd3) && (choose_send_i || Steady || (since_send_q == 3'd7));
  assign take_replay = choose_send && send_up && send_replay_valid;
  assign take_new = choose_send && send_up && !send_replay_valid && send_new_ok && new_i;
  assign store_valid = (store_left_q != '0);

  always_comb begin
    sent_hdr          = '0;
    sent_hdr.ack_kind = send_up ? send_ack_kind : ACK_NONE;
    sent_hdr.ack_seq  = SeqW'(send_ack_seq);
    sent_hdr.kind     = FLIT_IDLE;
    sent_hdr.seq      = SeqW'(send_idle_seq);
    sent_tag          = '0;
    if (take_replay) begin
      sent_hdr.kind = FLIT_PAYLOAD;
      sent_hdr.seq  = SeqW'(send_replay_flit[0][SeqWidth-1:0]);
      sent_tag      = send_replay_flit[0][TagW-1:0];
    end else if (take_new) begin
      sent_hdr.kind = FLIT_PAYLOAD;
      sent_hdr.seq  = SeqW'(send_next_seq);
      sent_tag      = sent_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_send_q <= '0;
      sent_count_q <= '0;
      store_left_q <= '0;
      store_beat_q <= '0;
      store_tag_q  <= '0;
      a2b_valid_q  <= 1'b0;
      a2b_hdr_q    <= '0;
      a2b_tag_q    <= '0;
    end else begin
      if (choose_send) begin
        since_send_q <= '0;
      end else if (since_send_q != 3'd7) begin
        since_send_q <= since_send_q + 3'd1;
      end

      if (take_new) begin
        sent_count_q <= sent_count_q + tag_t'(1);
        store_left_q <= 3'd4;
        store_beat_q <= '0;
        store_tag_q  <= sent_count_q;
      end else if (store_valid) begin
        store_left_q <= store_left_q - 3'd1;
        store_beat_q <= store_beat_q + 2'd1;
      end

      a2b_valid_q <= choose_send && !(lossy && drop_flit_i);
      a2b_hdr_q   <= sent_hdr;
      a2b_tag_q   <= sent_tag;
    end
  end

  // RECEIVE PATH AND NAK WORDS
  // The receiver sends a header with its ack fields at every choice. A requested nak word is planned with the
  // expected sequence of that cycle, unless withdrawn first, and reaches the sender in the next cycle.
  logic [2:0] since_recv_q;
  logic choose_recv;
  logic nak_pend_q;
  logic nak_want;
  logic nak_plan;
  logic [1:0] nak_wait_q;
  flit_hdr_t recv_hdr;

  assign choose_recv = (since_recv_q >= 3'd3) && (choose_recv_i || Steady || (since_recv_q == 3'd7));
  assign nak_want = (nak_pend_q && !nak_cancel) || nak_req;
  assign nak_plan = nak_want && (plan_nak_i || (nak_wait_q == 2'd2));

  always_comb begin
    recv_hdr          = '0;
    recv_hdr.ack_kind = recv_up ? recv_ack_kind : ACK_NONE;
    recv_hdr.ack_seq  = SeqW'(recv_ack_seq);
    recv_hdr.kind     = FLIT_IDLE;
    recv_hdr.seq      = SeqW'(recv_idle_seq);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_recv_q   <= '0;
      b2a_valid_q    <= 1'b0;
      b2a_hdr_q      <= '0;
      nak_pend_q     <= 1'b0;
      nak_wait_q     <= '0;
      nak_sent_q     <= 1'b0;
      nak_word_q     <= 1'b0;
      nak_word_seq_q <= '0;
    end else begin
      if (choose_recv) begin
        since_recv_q <= '0;
      end else if (since_recv_q != 3'd7) begin
        since_recv_q <= since_recv_q + 3'd1;
      end
      b2a_valid_q    <= choose_recv && !(lossy && drop_hdr_i);
      b2a_hdr_q      <= recv_hdr;

      nak_pend_q     <= nak_want && !nak_plan;
      nak_wait_q     <= (nak_want && !nak_plan) ? nak_wait_q + 2'd1 : '0;
      nak_sent_q     <= nak_plan;
      nak_word_q     <= nak_plan && !(lossy && drop_nak_i);
      nak_word_seq_q <= nak_seq;
    end
  end

  // SCOREBOARD
  // Every accepted flit must carry the tag of the next flit in sending order. The shadow keeps the tag stored
  // in each slot, so a new flit must find the previous one of its slot acknowledged.
  logic accept;
  tag_t recv_count_q;
  tag_t slot_tag_q[Window];
  logic [Window-1:0] slot_used_q;
  slot_t new_slot;
  seq_t span;
  seq_t old_seq;
  seq_t oldest_prev_q;
  logic [WaitW-1:0] wait_q;
  logic slot_tag_seen;

  assign accept = a2b_valid_q && (a2b_hdr_q.kind == FLIT_PAYLOAD) &&
                  (seq_t'(a2b_hdr_q.seq) == recv_expected);
  assign new_slot = slot_t'(send_next_seq);
  assign span = u_send.next_q - u_send.oldest_q;
  assign old_seq = slot_tag_q[new_slot][SeqWidth-1:0];
  assign slot_tag_seen = slot_used_q[new_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_count_q  <= '0;
      slot_used_q   <= '0;
      oldest_prev_q <= '0;
      wait_q        <= '0;
    end else begin
      if (accept) begin
        recv_count_q <= recv_count_q + tag_t'(1);
      end
      if (take_new) begin
        slot_used_q[new_slot] <= 1'b1;
      end
      oldest_prev_q <= u_send.oldest_q;

      // cycles with a flit unacknowledged since the loss ended or O last moved
      if (lossy || (span == '0) || (u_send.oldest_q != oldest_prev_q)) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_new) begin
      slot_tag_q[new_slot] <= sent_count_q;
    end
  end

  // INVARIANTS
  // The tag of sequence s, counted back from N. With these the checks below are inductive: the image of
  // every unacknowledged flit in the RAM, the read in flight, the stage and early registers, the flit on the
  // channel, and the acks in flight, none of them ahead of E.
  logic [1:0] settle_q;  // out of reset for three cycles, once the link-up ack has passed
  logic settled_q;
  seq_t next_seq;
  seq_t oldest_seq;
  seq_t send_seq;

  assign next_seq   = u_send.next_q;
  assign oldest_seq = u_send.oldest_q;
  assign send_seq   = u_send.send_q;

  function automatic tag_t tag_of(input seq_t seq);
    return sent_count_q - tag_t'(seq_t'(next_seq - seq));
  endfunction

  function automatic logic [BeatWidth-1:0] beat_of(input seq_t seq, input int unsigned beat);
    return {2'(beat), tag_of(seq)};
  endfunction

  // acks in flight trail E by at most the window
  function automatic logic ack_behind(input seq_t seq);
    return seq_t'(recv_expected - seq) <= seq_t'(Window);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[0], 1'b1};
    end
  end

  assign settled_q = settle_q[1];

  logic inv_ok;
  seq_t slot_seq;
  logic [2:0] fetch_ptr;
  logic [2:0] read_ptr;
  logic read_valid;

  assign fetch_ptr  = u_send.fetch_ptr_q;
  assign read_ptr   = u_send.rd_ptr_q;
  assign read_valid = u_send.rd_valid_q;

  always_comb begin
    inv_ok = 1'b1;

    // timers within their loads
    inv_ok &= (32'(u_send.guard_q) <= 2 * Rtt);
    inv_ok &= (32'(u_recv.u_rx.timer_q) <= NakTimer);

    // sequence state
    inv_ok &= !settled_q || (u_send.up_flag_q && u_send.up_sent_q && !u_send.ev_link_q);
    inv_ok &= !settled_q || (u_recv.up_flag_q && u_recv.up_sent_q && !u_recv.ev_link_q);
    inv_ok &= (span <= seq_t'(Window));
    inv_ok &= (seq_t'(send_seq - oldest_seq) <= span);
    inv_ok &= (seq_t'(recv_expected - oldest_seq) <= span);
    inv_ok &= (recv_count_q == tag_of(recv_expected));

    // acks in flight
    if (b2a_valid_q) inv_ok &= ack_behind(seq_t'(b2a_hdr_q.ack_seq));
    if (nak_word_q) inv_ok &= ack_behind(nak_word_seq_q);
    if (u_send.ev_hdr_q) inv_ok &= ack_behind(u_send.ev_hdr_seq_q);
    if (u_send.ev_nak_q) inv_ok &= ack_behind(u_send.ev_nak_seq_q);

    // flit on the channel
    if (a2b_valid_q && (a2b_hdr_q.kind == FLIT_PAYLOAD))
      inv_ok &= (a2b_tag_q == tag_of(seq_t'(a2b_hdr_q.seq)));

    // store of the last new flit
    if (store_left_q != '0) begin
      inv_ok &= (32'(since_send_q) + 32'(store_left_q) == 4);
      inv_ok &= (32'(store_beat_q) + 32'(store_left_q) == 4);
      inv_ok &= (store_tag_q == tag_of(seq_t'(next_seq - 1'b1)));
      inv_ok &= (u_send.store_seq_q == slot_t'(next_seq - 1'b1));
    end
    inv_ok &= (since_send_q <= 3'd7);

    // replay buffer image of every unacknowledged flit, beats not yet stored aside
    for (int unsigned slot = 0; slot < Window; slot++) begin
      slot_seq = seq_t'(next_seq - 1'b1) - seq_t'(slot_t'(slot_t'(next_seq - 1'b1) - slot_t'(slot)));
      for (int unsigned beat = 0; beat < FlitBeats; beat++) begin
        if ((seq_t'(slot_seq - oldest_seq) < span) &&
            !((slot_seq == seq_t'(next_seq - 1'b1)) && (store_left_q != '0) && (beat >= 32'(store_beat_q)))) begin
          inv_ok &= (u_send.u_ram.g_flops.mem_q[slot*FlitBeats+beat] == beat_of(slot_seq, beat));
        end
      end
      if (slot_used_q[slot]) inv_ok &= (slot_tag_q[slot] == tag_of(slot_seq));
    end

    // fetch: beats 0 to 3 of send_q, then 0 and 1 of the flit after it
    if (send_seq == next_seq) inv_ok &= (fetch_ptr == '0) && !u_send.staged_q && !read_valid;
    inv_ok &= (fetch_ptr <= 3'd6);
    if (fetch_ptr >= 3'd5) inv_ok &= (seq_t'(send_seq + 1'b1) != next_seq);
    if (read_valid) inv_ok &= (read_ptr == fetch_ptr - 3'd1);
    if (read_valid) begin
      inv_ok &= (u_send.u_ram.g_flops.rdata_q ==
                 beat_of(seq_t'(send_seq + seq_t'(read_ptr[2])), 32'(read_ptr[1:0])));
    end
    inv_ok &= (u_send.staged_q == ((fetch_ptr >= 3'd4) && !(read_valid && (read_ptr == 3'd3))));
    for (int unsigned beat = 0; beat < 6; beat++) begin
      if ((beat < 32'(fetch_ptr)) && !(read_valid && (32'(read_ptr) == beat))) begin
        if (beat < 4) inv_ok &= (u_send.stage_q[beat] == beat_of(send_seq, beat));
        if (beat >= 4)
          inv_ok &= (u_send.early_q[beat-4] == beat_of(seq_t'(send_seq + 1'b1), beat - 4));
      end
    end

    if (rst_ni) assert (inv_ok);
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // exactly once and in order
      if (accept) assert (a2b_tag_q == recv_count_q);
      assert (recv_expected == recv_count_q[SeqWidth-1:0]);

      // a resent flit comes out whole
      if (take_replay) assert (send_replay_flit[1] == {2'd1, send_replay_flit[0][TagW-1:0]});
      if (take_replay) assert (send_replay_flit[2] == {2'd2, send_replay_flit[0][TagW-1:0]});
      if (take_replay) assert (send_replay_flit[3] == {2'd3, send_replay_flit[0][TagW-1:0]});
      if (take_replay) assert (send_replay_flit[0][TagW+1:TagW] == 2'd0);

      // no overwrite of an unacknowledged slot
      assert (send_next_seq == sent_count_q[SeqWidth-1:0]);
      if (take_new && slot_tag_seen) assert (seq_t'(old_seq - u_send.oldest_q) >= span);
      if (store_valid)
        assert (u_send.u_ram.addr_i == {slot_t'(send_next_seq - 1'b1), store_beat_q});
    end
    if (rst_ni && Progress) begin
      assert (32'(wait_q) <= Bound);
    end
  end

endmodule
