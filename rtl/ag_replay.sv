// Go-back-N replay: sequence numbers, replay buffer, ack and nak handling and the receive sequence.
module ag_replay
  import ag_pkg::*;
#(
    parameter int unsigned SeqWidth  = SeqW,
    parameter int unsigned Window    = 32,  // a power of two below half the sequence range
    parameter int unsigned BeatWidth = BeatW
) (
    input logic clk_i,
    input logic rst_ni,

    // LINK STATE AND CONFIGURATION
    input logic                up_flag_i,
    input logic                link_up_i,
    input logic                cold_start_i,
    input logic [SeqWidth-1:0] peer_expected_seq_i,
    input logic [        15:0] rtt_i,
    input logic [        15:0] replay_timeout_i,
    input logic [         7:0] replay_limit_i,
    input logic [        15:0] nak_timer_i,

    // SEND PATH
    output logic      [           SeqWidth-1:0] tx_next_seq_o,
    output logic      [           SeqWidth-1:0] tx_idle_seq_o,
    output logic                                tx_up_o,          // up flag of the flits sent
    output logic                                tx_new_ok_o,
    input  logic                                tx_new_take_i,
    input  logic      [                    1:0] tx_new_stream_i,
    input  logic      [                    3:0] tx_new_coh_i,
    input  logic                                store_valid_i,
    input  logic      [                    1:0] store_beat_i,
    input  logic      [          BeatWidth-1:0] store_data_i,
    output logic                                replay_valid_o,
    output logic      [FlitBeats*BeatWidth-1:0] replay_flit_o,
    input  logic                                replay_take_i,
    output ack_kind_e                           ack_kind_o,
    output logic      [           SeqWidth-1:0] ack_seq_o,

    // DEFRAMER
    output logic      [SeqWidth-1:0] rx_expected_seq_o,
    input  logic                     rx_hdr_valid_i,
    input  logic                     rx_ack_valid_i,     // any good flit with the up flag
    input  flit_hdr_t                rx_hdr_i,

    // LANES
    input  logic                rx_nak_valid_i,
    input  logic [SeqWidth-1:0] rx_nak_seq_i,
    output logic                tx_nak_req_o,
    output logic                tx_nak_cancel_o,
    output logic [SeqWidth-1:0] tx_nak_seq_o,
    input  logic                tx_nak_sent_i,

    // EVENTS
    output logic       retrain_o,
    output logic       cnt_nak_o,
    output logic       cnt_replay_o,
    output logic       cnt_timeout_o,
    output logic [1:0] drop_stream_o,
    output logic [3:0] drop_coh_o
);

  `include "ag_assert.svh"

  localparam int unsigned SlotIdxW = $clog2(Window);  // slot, low bits of the sequence
  localparam int unsigned RamAw = SlotIdxW + 2;
  localparam int unsigned GuardW = 17;

  // SIGNALS
  logic up_flag_q;
  logic up_sent_q;
  logic link_event;

  logic ev_link_q;  // IN stage, one register per source
  logic [SeqWidth-1:0] ev_link_seq_q;
  logic ev_nak_q;
  logic [SeqWidth-1:0] ev_nak_seq_q;
  logic ev_hdr_q;
  logic ev_hdr_nak_q;
  logic [SeqWidth-1:0] ev_hdr_seq_q;
  logic hdr_new;
  logic hdr_held;

  logic [SeqWidth-1:0] next_q;  // N
  logic [SeqWidth-1:0] oldest_q;  // O
  logic [SeqWidth-1:0] send_q;  // next flit to send
  logic [SeqWidth-1:0] from_q;  // sequence of the last restart
  logic [GuardW-1:0] guard_q;  // cycles left in which a nak for from_q is ignored
  logic [15:0] timer_q;
  logic [7:0] restarts_q;

  logic expire_q;
  logic k_valid;
  logic [SeqWidth-1:0] k_seq;
  logic k_restart_req;
  logic k_guarded;
  logic k_timeout;
  logic [SeqWidth-1:0] span;
  logic [SeqWidth-1:0] k_dist;
  logic k_in_window;
  logic retire;
  logic restart;
  logic replaying;
  logic take;
  logic [SeqWidth-1:0] send_base;
  logic ack_beyond;
  logic jump;
  logic over_limit;

  logic restart_q;
  logic timeout_q;
  logic retrain_q;

  // RECEIVE SIDE
  ag_replay_rx #(
      .SeqWidth(SeqWidth),
      .Window  (Window)
  ) u_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .up_flag_i     (up_flag_i),
      .cold_start_i  (cold_start_i),
      .nak_timer_i   (nak_timer_i),
      .hdr_valid_i   (rx_hdr_valid_i),
      .hdr_i         (rx_hdr_i),
      .expected_seq_o(rx_expected_seq_o),
      .ack_kind_o    (ack_kind_o),
      .ack_seq_o     (ack_seq_o),
      .nak_req_o     (tx_nak_req_o),
      .nak_cancel_o  (tx_nak_cancel_o),
      .nak_seq_o     (tx_nak_seq_o),
      .nak_sent_i    (tx_nak_sent_i),
      .cnt_nak_o     (cnt_nak_o)
  );

  // IN STAGE
  // The peer's expected sequence from its link-up message acts as an ack and a restart when the up flag rises.
  // Headers of good flits and nak words count as acks even after the own up flag has dropped, because the
  // peer's training message can overtake its last flits on the lanes. Only a header or nak word taken with the
  // up flag set can restart.
  assign link_event = up_flag_i && !up_flag_q;

  // A header that loses K to another event stays registered until K takes it, unless a newer header with
  // its larger cumulative ack replaces it. Before a peer reset it can carry the last ack the survivor sees.
  assign hdr_new = rx_ack_valid_i && (rx_hdr_i.ack_kind != ACK_NONE);
  assign hdr_held = ev_hdr_q && (ev_link_q || ev_nak_q || expire_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_flag_q     <= 1'b0;
      up_sent_q     <= 1'b0;
      ev_link_q     <= 1'b0;
      ev_link_seq_q <= '0;
      ev_nak_q      <= 1'b0;
      ev_nak_seq_q  <= '0;
      ev_hdr_q      <= 1'b0;
      ev_hdr_nak_q  <= 1'b0;
      ev_hdr_seq_q  <= '0;
    end else begin
      up_flag_q     <= up_flag_i;
      up_sent_q     <= up_flag_i && up_flag_q;
      ev_link_q     <= link_event && !cold_start_i;
      ev_link_seq_q <= peer_expected_seq_i;
      ev_nak_q      <= rx_nak_valid_i && !cold_start_i;
      ev_nak_seq_q  <= rx_nak_seq_i;
      if (hdr_new || !hdr_held) begin
        ev_hdr_q     <= hdr_new && !cold_start_i;
        ev_hdr_nak_q <= rx_hdr_valid_i && (rx_hdr_i.ack_kind == ACK_NAK);
        ev_hdr_seq_q <= rx_hdr_i.ack_seq[SeqWidth-1:0];
      end else begin
        ev_hdr_q <= !cold_start_i;
      end
    end
  end

  // K STAGE
  // One event a cycle, in the order link-up, nak word, timeout, header. A header that meets another event
  // waits in the IN stage for the next cycle.
  assign span = next_q - oldest_q;

  always_comb begin
    k_valid       = 1'b1;
    k_seq         = ev_hdr_seq_q;
    k_restart_req = 1'b0;
    k_guarded     = 1'b0;
    k_timeout     = 1'b0;
    if (ev_link_q) begin
      k_seq         = ev_link_seq_q;
      k_restart_req = 1'b1;
    end else if (ev_nak_q) begin
      k_seq         = ev_nak_seq_q;
      k_restart_req = up_flag_q;
      k_guarded     = 1'b1;
    end else if (expire_q) begin
      k_seq         = oldest_q;
      k_restart_req = 1'b1;
      k_timeout     = 1'b1;
    end else if (ev_hdr_q) begin
      k_restart_req = ev_hdr_nak_q;
      k_guarded     = 1'b1;
    end else begin
      k_valid = 1'b0;
    end
  end

  // Stale sequences (1 to 32 behind O) and those outside the window fail the window test and change nothing.
  assign k_dist = k_seq - oldest_q;
  assign k_in_window = k_valid && (k_dist <= span) && !cold_start_i;
  assign retire = k_in_window && (k_dist != '0);
  assign restart     = k_in_window && k_restart_req && (k_seq != next_q) &&
                       !(k_guarded && (guard_q != '0) && (from_q == k_seq));

  // SEND POINTER
  // One writer: a restart, else an ack that passes the next flit to send, else the take increment.
  assign replaying = (send_q != next_q);
  assign take = replay_take_i || tx_new_take_i;
  assign send_base = send_q + SeqWidth'(take);
  assign ack_beyond = retire && (k_dist > SeqWidth'(send_base - oldest_q));
  assign jump = restart || ack_beyond;
  assign over_limit = restart && (replay_limit_i != '0) && (restarts_q >= replay_limit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q     <= '0;
      oldest_q   <= '0;
      send_q     <= '0;
      from_q     <= '0;
      guard_q    <= '0;
      timer_q    <= '0;
      restarts_q <= '0;
      restart_q  <= 1'b0;
      timeout_q  <= 1'b0;
      retrain_q  <= 1'b0;
      expire_q   <= 1'b0;
    end else if (cold_start_i) begin
      next_q     <= '0;
      oldest_q   <= '0;
      send_q     <= '0;
      from_q     <= '0;
      guard_q    <= '0;
      timer_q    <= '0;
      restarts_q <= '0;
      restart_q  <= 1'b0;
      timeout_q  <= 1'b0;
      retrain_q  <= 1'b0;
      expire_q   <= 1'b0;
    end else begin
      if (tx_new_take_i) begin
        next_q <= next_q + 1'b1;
      end
      if (retire) begin
        oldest_q <= k_seq;
      end

      if (restart) begin
        send_q <= k_seq;
      end else if (ack_beyond) begin
        send_q <= k_seq;
      end else begin
        send_q <= send_base;
      end

      // The guard runs only while up. A restart taken at the link-up resends nothing before the up state, and
      // the peer's header naks for it keep coming until the first resent flit reaches it.
      if (restart) begin
        from_q  <= k_seq;
        guard_q <= {rtt_i, 1'b0};
      end else if ((guard_q != '0) && link_up_i) begin
        guard_q <= guard_q - 1'b1;
      end

      if (retire || restart || (span == '0)) begin
        timer_q <= '0;
      end else if (link_up_i && (timer_q != '1)) begin
        timer_q <= timer_q + 1'b1;
      end

      if (retire || over_limit) begin
        restarts_q <= '0;
      end else if (restart && (restarts_q != '1)) begin
        restarts_q <= restarts_q + 1'b1;
      end

      // The timeout compare is registered to keep it off the K path. An expiry is not carried into a cycle
      // after O moved or a restart, where it would be stale.
      expire_q  <= link_up_i && (span != '0) && (timer_q >= replay_timeout_i) && !retire && !restart &&
                   !(expire_q && k_timeout);
      restart_q <= restart;
      timeout_q <= restart && k_timeout;
      retrain_q <= over_limit && link_up_i;
    end
  end

  assign tx_next_seq_o = next_q;
  assign tx_idle_seq_o = send_q;
  assign cnt_replay_o  = restart_q;
  assign cnt_timeout_o = timeout_q;
  assign retrain_o     = retrain_q;

  // The up flag goes into sent flits, and payload may be chosen, from two cycles after the rise of up_flag_i,
  // once K has applied the link-up ack to send_q and the stage. Earlier flits would name the old send_q, and
  // a resent flit staged before the link dropped could still be taken.
  assign tx_up_o       = up_flag_i && up_sent_q;

  // REPLAY BUFFER AND FETCH
  // A store of a numbered flit always completes and takes the port. The fetch of a resent flit waits for it.
  // The fetch reads the four beats of flit send_q and then the first two beats of the flit after it, which
  // are held apart until the take. The last two beats then arrive in time for the next flit time at x16.
  logic [SlotIdxW-1:0] store_seq_q;
  logic [1:0] store_next_q;
  logic [2:0] fetch_ptr_q;  // beats of send_q, then 4 and 5 for the next flit
  logic [2:0] fetch_next;
  logic [SeqWidth-1:0] fetch_seq;
  logic more_to_send;
  logic staged_q;
  logic issue;
  logic rd_valid_q;
  logic [2:0] rd_ptr_q;  // relative to send_q as it is in the cycle the data arrives
  logic ram_en;
  logic [RamAw-1:0] ram_addr;
  logic [BeatWidth-1:0] ram_rdata;
  logic [FlitBeats-1:0][BeatWidth-1:0] stage_q;
  logic [1:0][BeatWidth-1:0] early_q;

  // A read issued in the cycle of a jump is dropped with the fetch, so the jump is kept off the RAM inputs.
  assign more_to_send = (SeqWidth'(send_q + 1'b1) != next_q);
  assign issue = replaying && !store_valid_i && !cold_start_i &&
                 (!fetch_ptr_q[2] || (more_to_send && (fetch_ptr_q != 3'd6)));
  assign fetch_seq = fetch_ptr_q[2] ? SeqWidth'(send_q + 1'b1) : send_q;
  assign ram_en = store_valid_i || issue;
  assign ram_addr = store_valid_i ? {store_seq_q, store_beat_i} :
                                    {fetch_seq[SlotIdxW-1:0], fetch_ptr_q[1:0]};

  ag_ram_1p #(
      .Depth(FlitBeats * Window),
      .Width(BeatWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (store_valid_i),
      .addr_i (ram_addr),
      .wdata_i(store_data_i),
      .rdata_o(ram_rdata)
  );

  assign fetch_next = fetch_ptr_q + 3'(issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_seq_q  <= '0;
      store_next_q <= '0;
      fetch_ptr_q  <= '0;
      staged_q     <= 1'b0;
      rd_valid_q   <= 1'b0;
      rd_ptr_q     <= '0;
    end else begin
      if (tx_new_take_i) begin
        store_seq_q <= next_q[SlotIdxW-1:0];
      end
      if (store_valid_i) begin
        store_next_q <= store_beat_i + 2'd1;
      end

      rd_valid_q <= issue && !jump;
      rd_ptr_q   <= replay_take_i ? fetch_ptr_q - 3'd4 : fetch_ptr_q;

      if (jump || cold_start_i) begin
        fetch_ptr_q <= '0;
        staged_q    <= 1'b0;
      end else if (replay_take_i) begin
        // reads of the next flit now count from send_q
        fetch_ptr_q <= fetch_next - 3'd4;
        staged_q    <= 1'b0;
      end else begin
        fetch_ptr_q <= fetch_next;
        if (rd_valid_q && (rd_ptr_q == 3'd3)) begin
          staged_q <= 1'b1;
        end
      end
    end
  end

  // Beats of the next flit go to the early registers, or straight to the stage when the take comes with them.
  always_ff @(posedge clk_i) begin
    if (replay_take_i) begin
      stage_q[0] <= early_q[0];
      stage_q[1] <= early_q[1];
    end
    if (rd_valid_q) begin
      if (!rd_ptr_q[2] || replay_take_i) begin
        stage_q[rd_ptr_q[1:0]] <= ram_rdata;
      end else begin
        early_q[rd_ptr_q[0]] <= ram_rdata;
      end
    end
  end

  assign replay_valid_o = staged_q;
  assign replay_flit_o  = stage_q;

  // MESSAGE COUNTS OF STORED FLITS
  // A cold start walks the unacked flits one per cycle and reports what they held, so the drop counters need
  // no adder over the window. New flits wait until the walk has read every count.
  logic [Window-1:0][1:0] stream_count_q;
  logic [Window-1:0][3:0] coh_count_q;
  logic walk_q;
  logic [SeqWidth-1:0] walk_ptr_q;
  logic [SeqWidth-1:0] walk_end_q;
  logic [1:0] drop_stream_q;
  logic [3:0] drop_coh_q;
  logic [3:0] last_ack_valid;
  logic [3:0][SeqWidth-1:0] last_ack_seq;
  logic [SeqWidth-1:0] walk_start;

  // K never applies the acks still in the IN stage at a cold start or arriving in its cycle, and these can be
  // the peer's last before it reset. The walk starts at the furthest of them inside the window, so the flits
  // they acknowledge are not counted as dropped.
  assign last_ack_valid = {ev_hdr_q, ev_nak_q, hdr_new, rx_nak_valid_i};
  assign last_ack_seq = {ev_hdr_seq_q, ev_nak_seq_q, rx_hdr_i.ack_seq[SeqWidth-1:0], rx_nak_seq_i};

  always_comb begin
    walk_start = oldest_q;
    for (int unsigned i = 0; i < 4; i++) begin
      if (last_ack_valid[i] && (SeqWidth'(last_ack_seq[i] - oldest_q) <= span) &&
          (SeqWidth'(last_ack_seq[i] - oldest_q) > SeqWidth'(walk_start - oldest_q))) begin
        walk_start = last_ack_seq[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tx_new_take_i) begin
      stream_count_q[next_q[SlotIdxW-1:0]] <= tx_new_stream_i;
      coh_count_q[next_q[SlotIdxW-1:0]]    <= tx_new_coh_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q        <= 1'b0;
      walk_ptr_q    <= '0;
      walk_end_q    <= '0;
      drop_stream_q <= '0;
      drop_coh_q    <= '0;
    end else begin
      drop_stream_q <= '0;
      drop_coh_q    <= '0;
      if (cold_start_i) begin
        walk_q     <= (next_q != walk_start);
        walk_ptr_q <= walk_start;
        walk_end_q <= next_q;
      end else if (walk_q) begin
        drop_stream_q <= stream_count_q[walk_ptr_q[SlotIdxW-1:0]];
        drop_coh_q    <= coh_count_q[walk_ptr_q[SlotIdxW-1:0]];
        walk_ptr_q    <= walk_ptr_q + 1'b1;
        walk_q        <= (walk_ptr_q + 1'b1 != walk_end_q);
      end
    end
  end

  assign drop_stream_o = drop_stream_q;
  assign drop_coh_o = drop_coh_q;

  // New flits also wait while the link-up ack is on its way to K, so that the first payload flit after a warm
  // link-up is the one the peer expects.
  assign tx_new_ok_o = !replaying && (span < SeqWidth'(Window)) && !walk_q && !link_event && !ev_link_q;

  // ASSERTIONS
  `AG_ASSERT(WindowBound, span <= SeqWidth'(Window))
  `AG_ASSERT(SendInWindow, SeqWidth'(send_q - oldest_q) <= span)
  `AG_ASSERT(NewOnlyWhenAllowed, tx_new_take_i |-> tx_new_ok_o)
  `AG_ASSERT(SlotFreeAtTake, tx_new_take_i |-> span < SeqWidth'(Window))
  `AG_ASSERT(ResentFlitIsNext, replay_take_i |-> replay_flit_o[SeqWidth-1:0] == send_q)
  `AG_ASSERT(ExpiryRestarts, expire_q && !ev_link_q && !ev_nak_q && !cold_start_i |-> restart)
  `AG_ASSERT(ReplayTakeStaged, replay_take_i |-> staged_q && replaying)
  `AG_ASSERT(OneTake, !(replay_take_i && tx_new_take_i))
  `AG_ASSERT(NoTakeAtCold, cold_start_i |-> !tx_new_take_i && !replay_take_i)
  `AG_ASSERT(NakWordDownOnlyAcks, ev_nak_q && !up_flag_q |-> !restart)
  `AG_ASSERT(UpSentAfterLinkAck, tx_up_o |-> !link_event && !ev_link_q)
  `AG_ASSERT(ReadOnlyReplaying, issue |-> SeqWidth'(fetch_seq - oldest_q) < span)
  `AG_ASSERT(TakeAfterFourReads, replay_take_i |-> fetch_ptr_q >= 3'd4)
  `AG_ASSERT(RamOnePort, !(store_valid_i && issue))
  `AG_ASSERT(StoreInOrder, store_valid_i |-> store_beat_i == store_next_q)
  `AG_ASSERT(StoreAfterTake, tx_new_take_i |=> store_valid_i && store_beat_i == 2'd0)
  `AG_ASSERT(StoreRuns, store_valid_i && store_beat_i != 2'd3 |=> store_valid_i)
  `AG_ASSERT(NoTakeWhileStoring, tx_new_take_i |-> !store_valid_i || store_beat_i == 2'd3)
  `AG_ASSERT_KNOWN(ValidKnown, {replay_valid_o, tx_new_ok_o, retrain_o})
  `AG_COVER(ReplayAcrossWrap, replay_take_i && (send_q == '1))
  `AG_COVER(WindowFull, span == SeqWidth'(Window))
  `AG_COVER(RestartWhileStoring, restart && store_valid_i)
  `AG_COVER(AckPassesSend, ack_beyond && !restart)
  `AG_COVER(GuardedNak,
            k_in_window && k_guarded && k_restart_req && (guard_q != '0) && (from_q == k_seq))
  `AG_COVER(StaleAck,
            k_valid && !k_in_window && (SeqWidth'(oldest_q - k_seq - 1'b1) < SeqWidth'(Window)))
  `AG_COVER(AckOutsideWindow,
            k_valid && !k_in_window && (SeqWidth'(oldest_q - k_seq - 1'b1) >= SeqWidth'(Window)))
  `AG_COVER(NakWordAckWhileDown, ev_nak_q && !up_flag_q && retire)
  `AG_COVER(HeaderHeld, hdr_held)
  // Every data word between two headers leaves a cycle without a nak word, and a link-up or a timeout cannot
  // fill enough of them, so a held header is always taken before the next one arrives.
  `AG_ASSERT(HeldHeaderTaken, !(hdr_held && hdr_new))
  `AG_COVER(HeaderHeldAtTimeout, ev_hdr_q && expire_q && !ev_link_q && !ev_nak_q)
  `AG_COVER(TakeWithNextBeats, replay_take_i && (fetch_ptr_q == 3'd6))
  `AG_COVER(TimeoutRestart, restart && k_timeout)
  `AG_COVER(DropWalk, walk_q)

endmodule
