// ag_replay with and without fault M23, driven alike from reset, with their outputs compared every cycle.
// depth 4
module mutant_proof
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            up_flag_i,
    input logic            link_up_i,
    input logic            cold_start_i,
    input logic [SeqW-1:0] peer_expected_seq_i,
    input logic [    15:0] rtt_i,
    input logic [    15:0] replay_timeout_i,
    input logic [     7:0] replay_limit_i,
    input logic [    15:0] nak_timer_i,

    input logic             tx_new_take_i,
    input logic [      1:0] tx_new_stream_i,
    input logic [      3:0] tx_new_coh_i,
    input logic             store_valid_i,
    input logic [      1:0] store_beat_i,
    input logic [BeatW-1:0] store_data_i,
    input logic             replay_take_i,

    input logic      rx_hdr_valid_i,
    input logic      rx_ack_valid_i,
    input flit_hdr_t rx_hdr_i,

    input logic            rx_nak_valid_i,
    input logic [SeqW-1:0] rx_nak_seq_i,
    input logic            tx_nak_sent_i
);

  // OUTPUTS, GOLD THEN FAULTY
  typedef struct packed {
    logic [SeqW-1:0]  tx_next_seq;
    logic [SeqW-1:0]  tx_idle_seq;
    logic             tx_up;
    logic             tx_new_ok;
    logic             replay_valid;
    logic [1:0]       ack_kind;
    logic [SeqW-1:0]  ack_seq;
    logic [SeqW-1:0]  rx_expected_seq;
    logic             tx_nak_req;
    logic             tx_nak_cancel;
    logic [SeqW-1:0]  tx_nak_seq;
    logic             retrain;
    logic             cnt_nak;
    logic             cnt_replay;
    logic             cnt_timeout;
    logic [1:0]       drop_stream;
    logic [3:0]       drop_coh;
  } outputs_t;

  outputs_t gold_out, fault_out;
  logic [FlitW-1:0] gold_flit, fault_flit;

  ag_replay gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .up_flag_i          (up_flag_i),
      .link_up_i          (link_up_i),
      .cold_start_i       (cold_start_i),
      .peer_expected_seq_i(peer_expected_seq_i),
      .rtt_i              (rtt_i),
      .replay_timeout_i   (replay_timeout_i),
      .replay_limit_i     (replay_limit_i),
      .nak_timer_i        (nak_timer_i),
      .tx_next_seq_o      (gold_out.tx_next_seq),
      .tx_idle_seq_o      (gold_out.tx_idle_seq),
      .tx_up_o            (gold_out.tx_up),
      .tx_new_ok_o        (gold_out.tx_new_ok),
      .tx_new_take_i      (tx_new_take_i),
      .tx_new_stream_i    (tx_new_stream_i),
      .tx_new_coh_i       (tx_new_coh_i),
      .store_valid_i      (store_valid_i),
      .store_beat_i       (store_beat_i),
      .store_data_i       (store_data_i),
      .replay_valid_o     (gold_out.replay_valid),
      .replay_flit_o      (gold_flit),
      .replay_take_i      (replay_take_i),
      .ack_kind_o         (gold_out.ack_kind),
      .ack_seq_o          (gold_out.ack_seq),
      .rx_expected_seq_o  (gold_out.rx_expected_seq),
      .rx_hdr_valid_i     (rx_hdr_valid_i),
      .rx_ack_valid_i     (rx_ack_valid_i),
      .rx_hdr_i           (rx_hdr_i),
      .rx_nak_valid_i     (rx_nak_valid_i),
      .rx_nak_seq_i       (rx_nak_seq_i),
      .tx_nak_req_o       (gold_out.tx_nak_req),
      .tx_nak_cancel_o    (gold_out.tx_nak_cancel),
      .tx_nak_seq_o       (gold_out.tx_nak_seq),
      .tx_nak_sent_i      (tx_nak_sent_i),
      .retrain_o          (gold_out.retrain),
      .cnt_nak_o          (gold_out.cnt_nak),
      .cnt_replay_o       (gold_out.cnt_replay),
      .cnt_timeout_o      (gold_out.cnt_timeout),
      .drop_stream_o      (gold_out.drop_stream),
      .drop_coh_o         (gold_out.drop_coh)
  );

  gt_replay fault (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .up_flag_i          (up_flag_i),
      .link_up_i          (link_up_i),
      .cold_start_i       (cold_start_i),
      .peer_expected_seq_i(peer_expected_seq_i),
      .rtt_i              (rtt_i),
      .replay_timeout_i   (replay_timeout_i),
      .replay_limit_i     (replay_limit_i),
      .nak_timer_i        (nak_timer_i),
      .tx_next_seq_o      (fault_out.tx_next_seq),
      .tx_idle_seq_o      (fault_out.tx_idle_seq),
      .tx_up_o            (fault_out.tx_up),
      .tx_new_ok_o        (fault_out.tx_new_ok),
      .tx_new_take_i      (tx_new_take_i),
      .tx_new_stream_i    (tx_new_stream_i),
      .tx_new_coh_i       (tx_new_coh_i),
      .store_valid_i      (store_valid_i),
      .store_beat_i       (store_beat_i),
      .store_data_i       (store_data_i),
      .replay_valid_o     (fault_out.replay_valid),
      .replay_flit_o      (fault_flit),
      .replay_take_i      (replay_take_i),
      .ack_kind_o         (fault_out.ack_kind),
      .ack_seq_o          (fault_out.ack_seq),
      .rx_expected_seq_o  (fault_out.rx_expected_seq),
      .rx_hdr_valid_i     (rx_hdr_valid_i),
      .rx_ack_valid_i     (rx_ack_valid_i),
      .rx_hdr_i           (rx_hdr_i),
      .rx_nak_valid_i     (rx_nak_valid_i),
      .rx_nak_seq_i       (rx_nak_seq_i),
      .tx_nak_req_o       (fault_out.tx_nak_req),
      .tx_nak_cancel_o    (fault_out.tx_nak_cancel),
      .tx_nak_seq_o       (fault_out.tx_nak_seq),
      .tx_nak_sent_i      (tx_nak_sent_i),
      .retrain_o          (fault_out.retrain),
      .cnt_nak_o          (fault_out.cnt_nak),
      .cnt_replay_o       (fault_out.cnt_replay),
      .cnt_timeout_o      (fault_out.cnt_timeout),
      .drop_stream_o      (fault_out.drop_stream),
      .drop_coh_o         (fault_out.drop_coh)
  );

  // START IN RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Registers without reset power up alike in both copies. The RAM macros are cut, so both copies must issue
  // the same RAM requests and then read the same, otherwise free, data.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (gold.stage_q == fault.stage_q);
      assume (gold.early_q == fault.early_q);
      assume (gold.stream_count_q == fault.stream_count_q);
      assume (gold.coh_count_q == fault.coh_count_q);
    end
    assume (gold.ram_rdata == fault.ram_rdata);
  end

  // CHECKS
  // The replay flit counts only while it is offered, which is how ag_flit_send reads it.
  always_comb begin
    assert (gold.ram_en == fault.ram_en);
    if (gold.ram_en) assert (gold.ram_addr == fault.ram_addr);
    assert (gold_out == fault_out);
    if (gold_out.replay_valid) assert (gold_flit == fault_flit);
  end

  // INDUCTION LEMMAS
  // Apart from the fault's own flop, the copies differ only in stage beat 0, and only until the fetch that
  // follows every reset has rewritten it.
  always_comb begin
    assert ({gold.up_flag_q, gold.up_sent_q, gold.ev_link_q, gold.ev_link_seq_q, gold.ev_nak_q, gold.ev_nak_seq_q,
             gold.ev_hdr_q, gold.ev_hdr_nak_q, gold.ev_hdr_seq_q} ==
            {fault.up_flag_q, fault.up_sent_q, fault.ev_link_q, fault.ev_link_seq_q, fault.ev_nak_q,
             fault.ev_nak_seq_q, fault.ev_hdr_q, fault.ev_hdr_nak_q, fault.ev_hdr_seq_q});
    assert ({gold.next_q, gold.oldest_q, gold.send_q, gold.from_q, gold.guard_q, gold.timer_q, gold.restarts_q,
             gold.restart_q, gold.timeout_q, gold.retrain_q, gold.expire_q} ==
            {fault.next_q, fault.oldest_q, fault.send_q, fault.from_q, fault.guard_q, fault.timer_q,
             fault.restarts_q, fault.restart_q, fault.timeout_q, fault.retrain_q, fault.expire_q});
    assert ({gold.store_seq_q, gold.store_next_q, gold.fetch_ptr_q, gold.staged_q, gold.rd_ptr_q} ==
            {fault.store_seq_q, fault.store_next_q, fault.fetch_ptr_q, fault.staged_q, fault.rd_ptr_q});
    assert (gold.early_q == fault.early_q);
    assert ({gold.stream_count_q, gold.coh_count_q, gold.walk_q, gold.walk_ptr_q, gold.walk_end_q,
             gold.drop_stream_q, gold.drop_coh_q} ==
            {fault.stream_count_q, fault.coh_count_q, fault.walk_q, fault.walk_ptr_q, fault.walk_end_q,
             fault.drop_stream_q, fault.drop_coh_q});
    assert ({gold.u_rx.expected_q, gold.u_rx.naking_q, gold.u_rx.timer_q, gold.u_rx.up_flag_q, gold.u_rx.req_q,
             gold.u_rx.cancel_q, gold.u_rx.sent_q, gold.u_rx.pending_q} ==
            {fault.u_rx.expected_q, fault.u_rx.naking_q, fault.u_rx.timer_q, fault.u_rx.up_flag_q,
             fault.u_rx.req_q, fault.u_rx.cancel_q, fault.u_rx.sent_q, fault.u_rx.pending_q});
    assert (gold.stage_q[3:1] == fault.stage_q[3:1]);
    if (gold.rd_valid_q != fault.rd_valid_q)
      assert (!gold.rd_valid_q && gold.rd_ptr_q == 3'd0 && gold.fetch_ptr_q == 3'd0 && !gold.staged_q);
    // A take in the first cycles, which the free inputs allow, copies the early beats over beat 0 and leaves
    // the pointer at 4 or 5 until the next take or jump.
    if (gold.stage_q[0] != fault.stage_q[0])
      assert (!gold.staged_q && !(gold.rd_valid_q && gold.rd_ptr_q == 3'd3) &&
              (gold.fetch_ptr_q == 3'd0 || gold.fetch_ptr_q[2] ||
               (gold.fetch_ptr_q == 3'd1 && gold.rd_valid_q && fault.rd_valid_q && gold.rd_ptr_q == 3'd0)));
  end

endmodule
