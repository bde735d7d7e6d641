// One die's adapter: protocol ports, link layer and lanes.
module ag_top
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,
    output logic        irq_o,

    // LANES
    output logic [NumLanes-1:0][LaneW-1:0] lane_tx_o,
    input  logic [NumLanes-1:0][LaneW-1:0] lane_rx_i,

    // SIDEBAND
    output logic           sb_tx_valid_o,
    input  logic           sb_tx_ready_i,
    output logic [SbW-1:0] sb_tx_data_o,
    input  logic           sb_rx_valid_i,
    input  logic [SbW-1:0] sb_rx_data_i,

    // AXI4 SUBORDINATE (local manager to far die)
    input  logic         s_axi_awvalid_i,
    output logic         s_axi_awready_o,
    input  logic [  7:0] s_axi_awid_i,
    input  logic [ 63:0] s_axi_awaddr_i,
    input  logic [  7:0] s_axi_awlen_i,
    input  logic [  2:0] s_axi_awsize_i,
    input  logic [  1:0] s_axi_awburst_i,
    input  logic         s_axi_awlock_i,
    input  logic [  3:0] s_axi_awcache_i,
    input  logic [  2:0] s_axi_awprot_i,
    input  logic [  3:0] s_axi_awqos_i,
    input  logic [  3:0] s_axi_awregion_i,
    input  logic         s_axi_wvalid_i,
    output logic         s_axi_wready_o,
    input  logic [511:0] s_axi_wdata_i,
    input  logic [ 63:0] s_axi_wstrb_i,
    input  logic         s_axi_wlast_i,
    output logic         s_axi_bvalid_o,
    input  logic         s_axi_bready_i,
    output logic [  7:0] s_axi_bid_o,
    output logic [  1:0] s_axi_bresp_o,
    input  logic         s_axi_arvalid_i,
    output logic         s_axi_arready_o,
    input  logic [  7:0] s_axi_arid_i,
    input  logic [ 63:0] s_axi_araddr_i,
    input  logic [  7:0] s_axi_arlen_i,
    input  logic [  2:0] s_axi_arsize_i,
    input  logic [  1:0] s_axi_arburst_i,
    input  logic         s_axi_arlock_i,
    input  logic [  3:0] s_axi_arcache_i,
    input  logic [  2:0] s_axi_arprot_i,
    input  logic [  3:0] s_axi_arqos_i,
    input  logic [  3:0] s_axi_arregion_i,
    output logic         s_axi_rvalid_o,
    input  logic         s_axi_rready_i,
    output logic [  7:0] s_axi_rid_o,
    output logic [511:0] s_axi_rdata_o,
    output logic [  1:0] s_axi_rresp_o,
    output logic         s_axi_rlast_o,

    // AXI4 MANAGER (far die requests issued here)
    output logic         m_axi_awvalid_o,
    input  logic         m_axi_awready_i,
    output logic [  7:0] m_axi_awid_o,
    output logic [ 63:0] m_axi_awaddr_o,
    output logic [  7:0] m_axi_awlen_o,
    output logic [  2:0] m_axi_awsize_o,
    output logic [  1:0] m_axi_awburst_o,
    output logic         m_axi_awlock_o,
    output logic [  3:0] m_axi_awcache_o,
    output logic [  2:0] m_axi_awprot_o,
    output logic [  3:0] m_axi_awqos_o,
    output logic [  3:0] m_axi_awregion_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,
    output logic [511:0] m_axi_wdata_o,
    output logic [ 63:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o,
    input  logic [  7:0] m_axi_bid_i,
    input  logic [  1:0] m_axi_bresp_i,
    output logic         m_axi_arvalid_o,
    input  logic         m_axi_arready_i,
    output logic [  7:0] m_axi_arid_o,
    output logic [ 63:0] m_axi_araddr_o,
    output logic [  7:0] m_axi_arlen_o,
    output logic [  2:0] m_axi_arsize_o,
    output logic [  1:0] m_axi_arburst_o,
    output logic         m_axi_arlock_o,
    output logic [  3:0] m_axi_arcache_o,
    output logic [  2:0] m_axi_arprot_o,
    output logic [  3:0] m_axi_arqos_o,
    output logic [  3:0] m_axi_arregion_o,
    input  logic         m_axi_rvalid_i,
    output logic         m_axi_rready_o,
    input  logic [  7:0] m_axi_rid_i,
    input  logic [511:0] m_axi_rdata_i,
    input  logic [  1:0] m_axi_rresp_i,
    input  logic         m_axi_rlast_i,

    // AXI4-STREAM IN
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,
    input  logic [511:0] s_axis_tdata_i,
    input  logic [ 63:0] s_axis_tkeep_i,
    input  logic         s_axis_tlast_i,
    input  logic [  7:0] s_axis_tid_i,
    input  logic [  7:0] s_axis_tdest_i,

    // AXI4-STREAM OUT
    output logic         m_axis_tvalid_o,
    input  logic         m_axis_tready_i,
    output logic [511:0] m_axis_tdata_o,
    output logic [ 63:0] m_axis_tkeep_o,
    output logic         m_axis_tlast_o,
    output logic [  7:0] m_axis_tid_o,
    output logic [  7:0] m_axis_tdest_o,

    // COHERENCE REQ IN AND OUT
    input  logic                   coh_req_tx_valid_i,
    output logic                   coh_req_tx_ready_o,
    input  logic [CohPayloadW-1:0] coh_req_tx_payload_i,
    input  logic                   coh_req_tx_has_data_i,
    input  logic [          511:0] coh_req_tx_data_i,
    output logic                   coh_req_rx_valid_o,
    input  logic                   coh_req_rx_ready_i,
    output logic [CohPayloadW-1:0] coh_req_rx_payload_o,
    output logic                   coh_req_rx_has_data_o,
    output logic [          511:0] coh_req_rx_data_o,

    // COHERENCE SNP IN AND OUT
    input  logic                   coh_snp_tx_valid_i,
    output logic                   coh_snp_tx_ready_o,
    input  logic [CohPayloadW-1:0] coh_snp_tx_payload_i,
    input  logic                   coh_snp_tx_has_data_i,
    input  logic [          511:0] coh_snp_tx_data_i,
    output logic                   coh_snp_rx_valid_o,
    input  logic                   coh_snp_rx_ready_i,
    output logic [CohPayloadW-1:0] coh_snp_rx_payload_o,
    output logic                   coh_snp_rx_has_data_o,
    output logic [          511:0] coh_snp_rx_data_o,

    // COHERENCE RSP IN AND OUT
    input  logic                   coh_rsp_tx_valid_i,
    output logic                   coh_rsp_tx_ready_o,
    input  logic [CohPayloadW-1:0] coh_rsp_tx_payload_i,
    input  logic                   coh_rsp_tx_has_data_i,
    input  logic [          511:0] coh_rsp_tx_data_i,
    output logic                   coh_rsp_rx_valid_o,
    input  logic                   coh_rsp_rx_ready_i,
    output logic [CohPayloadW-1:0] coh_rsp_rx_payload_o,
    output logic                   coh_rsp_rx_has_data_o,
    output logic [          511:0] coh_rsp_rx_data_o,

    // TIME
    output logic [StampW-1:0] time_o

);

  `include "ag_assert.svh"

  // RESET
  logic rst_n;

  ag_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // REGISTERS TO UNITS
  train_cfg_t                                       cfg;
  credit_adv_t                                      local_adv;
  logic             [ NumClasses-1:0][         3:0] weight;
  logic                                             axi_en;
  logic                                             stream_en;
  logic                                             coh_en;

  // TIME AND DETERMINISTIC LATENCY
  det_cfg_t                                         det_cfg;
  det_cfg_t                                         det_next;
  logic                                             det_open_next;
  det_status_t                                      det_status;
  train_cfg_t                                       train_cfg;
  logic                                             time_retrain_req;
  logic             [            7:0]               tx_drain;
  logic             [TrainedMinW-1:0]               trained_min;
  logic                                             det_late;
  logic                                             train_ctrl_valid;
  ctrl_msg_t                                        train_ctrl;
  logic                                             train_ctrl_ready;
  logic                                             ctrl_tx_launch;

  // DETERMINISTIC STREAM SENDING
  logic                                             pick_kept;
  logic             [StreamBankW-1:0]               stream_bank;
  logic                                             stream_staged;
  logic                                             det_slot;
  logic                                             det_plain;
  logic                                             det_accept;
  logic             [           31:0]               det_due;
  logic             [            1:0][        31:0] det_launch_due;
  logic             [            1:0]               det_launch;
  logic                                             tx_new_ok;

  // TRAINING
  train_status_t                                    train_status;
  logic                                             train_sb_tx_valid;
  sb_msg_t                                          train_sb_tx;
  logic                                             train_sb_tx_ready;
  logic                                             train_sb_rx_valid;
  sb_msg_t                                          train_sb_rx;
  lane_mode_e                                       lane_mode;
  width_e                                           width;
  lane_map_t                                        tx_map;
  lane_map_t                                        rx_map;
  logic                                             rx_reverse;
  logic                                             pattern_clear;
  logic             [   NumLanes-1:0]               rx_pattern_good;
  logic             [   NumLanes-1:0][LaneIdxW-1:0] rx_pattern_lane;
  logic                                             rx_locked;
  logic                                             rx_flit_mode;
  logic             [   NumLanes-1:0]               rx_marker_err;
  logic                                             flit_en;
  logic                                             up_flag;
  logic                                             link_up;
  logic                                             cold_start;
  credit_adv_t                                      peer_adv;
  logic                                             ctrl_tx_valid;
  ctrl_msg_t                                        ctrl_tx;
  logic                                             ctrl_tx_ready;
  logic                                             ctrl_rx_valid;
  ctrl_msg_t                                        ctrl_rx;
  logic             [     StampW-1:0]               ctrl_rx_stamp;

  // FLIT AND LANES
  logic             [      BeatW-1:0]               tx_beat;
  logic                                             tx_beat_valid;
  logic                                             tx_beat_sof;
  logic                                             tx_beat_ready;
  logic                                             tx_marker_notice;
  logic                                             tx_flit_launch;
  logic                                             tx_nak_hold;
  logic             [      BeatW-1:0]               rx_beat;
  logic                                             rx_beat_valid;
  logic                                             rx_beat_sof;
  logic                                             rx_flit_arrive;
  logic                                             rx_crc_err;
  logic                                             rx_up_flag;
  logic             [       SeqW-1:0]               rx_expected_seq;

  logic                                             tx_nak_sent;
  logic                                             rx_nak_valid;
  logic             [       SeqW-1:0]               rx_nak_seq;
  logic             [       SeqW-1:0]               peer_expected_seq;

  // REPLAY
  logic                                             tx_nak_req;
  logic                                             tx_nak_cancel;
  logic             [       SeqW-1:0]               tx_nak_seq;
  logic             [           15:0]               replay_timeout;
  logic             [            7:0]               replay_limit;
  logic             [           15:0]               nak_timer;
  logic                                             replay_retrain;
  logic                                             replay_cnt_nak;
  logic                                             replay_cnt_replay;
  logic                                             replay_cnt_timeout;
  logic             [            2:0]               replay_drop_stream;
  logic             [            4:0]               replay_drop_coh;

  // ARBITER
  logic                                             pick_valid;
  logic                                             pick_held;
  msg_t                                             pick_msg;
  logic                                             pick_ready;
  logic                                             pick_spare;
  logic                                             pick_placed;
  logic             [            3:0]               pack_slots_free;
  logic                                             pack_link_ok;
  logic                                             hdr_credit_valid;
  logic             [     ClassW-1:0]               hdr_credit_class;
  logic             [    CreditW-1:0]               hdr_credit_count;
  logic                                             hdr_credit_chosen;
  logic                                             hdr_credit_take;
  logic                                             rx_msg_valid;
  msg_t                                             rx_msg;
  logic                                             rx_credit_valid;
  logic             [     ClassW-1:0]               rx_credit_class;
  logic             [    CreditW-1:0]               rx_credit_count;
  logic                                             rx_link_valid;
  link_credit_msg_t                                 rx_link;
  logic             [      RxBufAw:0]               rxbuf_used;
  logic             [      RxBufAw:0]               rxbuf_data_used;
  credit_mirror_t                                   credit_mirror;
  logic                                             rxbuf_overflow;

  // PROTOCOL LAYER
  logic             [ NumClasses-1:0]               class_tx_valid;
  msg_t             [ NumClasses-1:0]               class_tx_msg;
  logic             [ NumClasses-1:0]               class_tx_ready;
  logic             [ NumClasses-1:0]               class_rx_ready;
  logic                                             class_rx_valid;
  msg_t                                             class_rx_msg;
  logic             [            2:0]               stream_drop;
  logic                                             stream_abort;
  logic             [ NumClasses-1:0]               class_rx_first;
  logic                                             rx_stream_held;
  // verilator lint_off UNUSEDSIGNAL
  stream_msg_t                                      rx_msg_stream;  // class and flag only
  // verilator lint_on UNUSEDSIGNAL
  logic                                             rx_det_write;
  logic             [            3:0]               coh_lost;
  logic                                             axi_down;
  logic             [            1:0]               axi_slverr;
  logic                                             axi_wfill;
  logic             [            3:0]               axi_resp_drop;

  // UNITS
  ag_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .pready_o            (pready_o),
      .prdata_o            (prdata_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .sb_tx_valid_o       (sb_tx_valid_o),
      .sb_tx_ready_i       (sb_tx_ready_i),
      .sb_tx_data_o        (sb_tx_data_o),
      .sb_rx_valid_i       (sb_rx_valid_i),
      .sb_rx_data_i        (sb_rx_data_i),
      .cfg_o               (cfg),
      .local_adv_o         (local_adv),
      .status_i            (train_status),
      .train_sb_tx_valid_i (train_sb_tx_valid),
      .train_sb_tx_i       (train_sb_tx),
      .train_sb_tx_ready_o (train_sb_tx_ready),
      .train_sb_rx_valid_o (train_sb_rx_valid),
      .train_sb_rx_o       (train_sb_rx),
      .weight_o            (weight),
      .axi_en_o            (axi_en),
      .stream_en_o         (stream_en),
      .coh_en_o            (coh_en),
      .rxbuf_used_i        (rxbuf_used),
      .rxbuf_data_used_i   (rxbuf_data_used),
      .credit_mirror_i     (credit_mirror),
      .rxbuf_overflow_i    (rxbuf_overflow),
      .rx_locked_i         (rx_locked),
      .axi_down_i          (axi_down),
      .rx_crc_err_i        (rx_crc_err),
      .rx_marker_err_i     (rx_marker_err),
      .stream_drop_i       (stream_drop),
      .stream_abort_i      (stream_abort),
      .coh_lost_i          (coh_lost),
      .replay_timeout_o    (replay_timeout),
      .replay_limit_o      (replay_limit),
      .nak_timer_o         (nak_timer),
      .replay_cnt_nak_i    (replay_cnt_nak),
      .replay_cnt_replay_i (replay_cnt_replay),
      .replay_cnt_timeout_i(replay_cnt_timeout),
      .replay_retrain_i    (replay_retrain),
      .replay_drop_stream_i(replay_drop_stream),
      .replay_drop_coh_i   (replay_drop_coh),
      .axi_slverr_i        (axi_slverr),
      .axi_wfill_i         (axi_wfill),
      .axi_resp_drop_i     (axi_resp_drop),
      .time_i              (time_o),
      .det_cfg_o           (det_cfg),
      .det_next_o          (det_next),
      .det_status_i        (det_status),
      .trained_min_i       (trained_min),
      .det_late_i          (det_late)
  );

  always_comb begin
    train_cfg             = cfg;
    train_cfg.retrain_req = time_retrain_req;
  end

  ag_time u_time (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .det_cfg_i         (det_cfg),
      .retrain_req_i     (cfg.retrain_req),
      .det_next_i        (det_next),
      .tx_drain_i        (tx_drain),
      .trained_min_i     (trained_min),
      .state_i           (train_status.state),
      .up_i              (train_status.up),
      .flit_en_i         (flit_en),
      .one_way_i         (train_status.one_way),
      .tx_new_ok_i       (tx_new_ok),
      .train_ctrl_valid_i(train_ctrl_valid),
      .train_ctrl_i      (train_ctrl),
      .train_ctrl_ready_o(train_ctrl_ready),
      .ctrl_tx_valid_o   (ctrl_tx_valid),
      .ctrl_tx_o         (ctrl_tx),
      .ctrl_tx_ready_i   (ctrl_tx_ready),
      .ctrl_tx_launch_i  (ctrl_tx_launch),
      .ctrl_rx_valid_i   (ctrl_rx_valid),
      .ctrl_rx_i         (ctrl_rx),
      .ctrl_rx_stamp_i   (ctrl_rx_stamp),
      .time_o            (time_o),
      .status_o          (det_status),
      .det_open_next_o   (det_open_next),
      .retrain_req_o     (time_retrain_req)
  );

  ag_train u_train (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .time_i             (time_o),
      .cfg_i              (train_cfg),
      .local_adv_i        (local_adv),
      .status_o           (train_status),
      .sb_tx_valid_o      (train_sb_tx_valid),
      .sb_tx_o            (train_sb_tx),
      .sb_tx_ready_i      (train_sb_tx_ready),
      .sb_rx_valid_i      (train_sb_rx_valid),
      .sb_rx_i            (train_sb_rx),
      .lane_mode_o        (lane_mode),
      .width_o            (width),
      .tx_map_o           (tx_map),
      .rx_map_o           (rx_map),
      .rx_reverse_o       (rx_reverse),
      .pattern_clear_o    (pattern_clear),
      .rx_pattern_good_i  (rx_pattern_good),
      .rx_pattern_lane_i  (rx_pattern_lane),
      .rx_locked_i        (rx_locked),
      .rx_flit_mode_i     (rx_flit_mode),
      .rx_marker_err_i    (rx_marker_err),
      .flit_en_o          (flit_en),
      .up_flag_o          (up_flag),
      .link_up_o          (link_up),
      .cold_start_o       (cold_start),
      .peer_adv_o         (peer_adv),
      .ctrl_tx_valid_o    (train_ctrl_valid),
      .ctrl_tx_o          (train_ctrl),
      .ctrl_tx_ready_i    (train_ctrl_ready),
      .ctrl_rx_valid_i    (ctrl_rx_valid),
      .ctrl_rx_i          (ctrl_rx),
      .ctrl_rx_stamp_i    (ctrl_rx_stamp),
      .rx_crc_err_i       (rx_crc_err),
      .rx_up_flag_i       (rx_up_flag),
      .rx_expected_seq_i  (rx_expected_seq),
      .replay_retrain_i   (replay_retrain),
      .peer_expected_seq_o(peer_expected_seq)
  );

  ag_lane u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .mode_i            (lane_mode),
      .width_i           (width),
      .tx_map_i          (tx_map),
      .rx_map_i          (rx_map),
      .rx_reverse_i      (rx_reverse),
      .am_interval_i     (cfg.am_interval),
      .pattern_err_max_i (cfg.pattern_err_max),
      .pattern_clear_i   (pattern_clear),
      .lane_tx_o         (lane_tx_o),
      .lane_rx_i         (lane_rx_i),
      .tx_beat_i         (tx_beat),
      .tx_beat_valid_i   (tx_beat_valid),
      .tx_beat_sof_i     (tx_beat_sof),
      .tx_beat_ready_o   (tx_beat_ready),
      .tx_marker_notice_o(tx_marker_notice),
      .tx_flit_launch_o  (tx_flit_launch),
      .tx_nak_req_i      (tx_nak_req),
      .tx_nak_cancel_i   (tx_nak_cancel),
      .tx_nak_seq_i      (tx_nak_seq),
      .tx_nak_hold_i     (tx_nak_hold),
      .tx_nak_sent_o     (tx_nak_sent),
      .rx_beat_o         (rx_beat),
      .rx_beat_valid_o   (rx_beat_valid),
      .rx_beat_sof_o     (rx_beat_sof),
      .rx_flit_arrive_o  (rx_flit_arrive),
      .rx_nak_valid_o    (rx_nak_valid),
      .rx_nak_seq_o      (rx_nak_seq),
      .rx_pattern_good_o (rx_pattern_good),
      .rx_pattern_lane_o (rx_pattern_lane),
      .rx_locked_o       (rx_locked),
      .rx_flit_mode_o    (rx_flit_mode),
      .rx_marker_err_o   (rx_marker_err)
  );

  ag_flit u_flit (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .time_i             (time_o),
      .flit_en_i          (flit_en),
      .up_flag_i          (up_flag),
      .link_up_i          (link_up),
      .cold_start_i       (cold_start),
      .width_i            (width),
      .peer_expected_seq_i(peer_expected_seq),
      .rtt_i              (train_status.rtt),
      .replay_timeout_i   (replay_timeout),
      .replay_limit_i     (replay_limit),
      .nak_timer_i        (nak_timer),
      .pick_valid_i       (pick_valid),
      .pick_msg_i         (pick_msg),
      .pick_kept_i        (pick_kept),
      .pick_held_i        (pick_held),
      .pick_spare_i       (pick_spare),
      .pick_ready_o       (pick_ready),
      .pick_placed_o      (pick_placed),
      .pack_slots_free_o  (pack_slots_free),
      .pack_link_ok_o     (pack_link_ok),
      .hdr_credit_valid_i (hdr_credit_valid),
      .hdr_credit_class_i (hdr_credit_class),
      .hdr_credit_count_i (hdr_credit_count),
      .hdr_credit_chosen_o(hdr_credit_chosen),
      .hdr_credit_take_o  (hdr_credit_take),
      .ctrl_tx_valid_i    (ctrl_tx_valid),
      .ctrl_tx_i          (ctrl_tx),
      .ctrl_tx_ready_o    (ctrl_tx_ready),
      .ctrl_tx_launch_o   (ctrl_tx_launch),
      .ctrl_rx_valid_o    (ctrl_rx_valid),
      .ctrl_rx_o          (ctrl_rx),
      .ctrl_rx_stamp_o    (ctrl_rx_stamp),
      .tx_beat_o          (tx_beat),
      .tx_beat_valid_o    (tx_beat_valid),
      .tx_beat_sof_o      (tx_beat_sof),
      .tx_beat_ready_i    (tx_beat_ready),
      .tx_marker_notice_i (tx_marker_notice),
      .tx_flit_launch_i   (tx_flit_launch),
      .tx_nak_hold_o      (tx_nak_hold),
      .tx_nak_req_o       (tx_nak_req),
      .tx_nak_cancel_o    (tx_nak_cancel),
      .tx_nak_seq_o       (tx_nak_seq),
      .tx_nak_sent_i      (tx_nak_sent),
      .rx_nak_valid_i     (rx_nak_valid),
      .rx_nak_seq_i       (rx_nak_seq),
      .rx_beat_i          (rx_beat),
      .rx_beat_valid_i    (rx_beat_valid),
      .rx_beat_sof_i      (rx_beat_sof),
      .rx_flit_arrive_i   (rx_flit_arrive),
      .rx_flit_mode_i     (rx_flit_mode),
      .rx_msg_valid_o     (rx_msg_valid),
      .rx_msg_o           (rx_msg),
      .rx_credit_valid_o  (rx_credit_valid),
      .rx_credit_class_o  (rx_credit_class),
      .rx_credit_count_o  (rx_credit_count),
      .rx_link_valid_o    (rx_link_valid),
      .rx_link_o          (rx_link),
      .rx_crc_err_o       (rx_crc_err),
      .rx_up_flag_o       (rx_up_flag),
      .rx_expected_seq_o  (rx_expected_seq),
      .replay_retrain_o   (replay_retrain),
      .cnt_nak_o          (replay_cnt_nak),
      .cnt_replay_o       (replay_cnt_replay),
      .cnt_timeout_o      (replay_cnt_timeout),
      .drop_stream_o      (replay_drop_stream),
      .drop_coh_o         (replay_drop_coh),
      .det_keep_i         (det_cfg.det_mode ? det_cfg.share : '0),
      .det_slot_o         (det_slot),
      .det_plain_o        (det_plain),
      .det_launch_o       (det_launch),
      .det_launch_due_o   (det_launch_due),
      .tx_new_ok_o        (tx_new_ok)
  );

  ag_det_bound u_det_bound (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .link_up_i       (train_status.up),
      .width_i         (width),
      .one_way_i       (train_status.one_way),
      .rtt_odd_i       (train_status.rtt[0]),
      .trained_min_o   (trained_min),
      .tx_drain_o      (tx_drain),
      .cold_start_i    (cold_start),
      .det_accept_i    (det_accept),
      .det_due_i       (det_due),
      .det_launch_i    (det_launch),
      .det_due_launch_i(det_launch_due),
      .tx_new_ok_i     (tx_new_ok),
      .nak_sent_i      (tx_nak_sent)
  );

  ag_arb u_arb (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .link_up_i          (link_up),
      .cold_start_i       (cold_start),
      .peer_adv_i         (peer_adv),
      .local_adv_i        (local_adv),
      .weight_i           (weight),
      .det_mode_i         (det_cfg.det_mode),
      .tx_valid_i         (class_tx_valid),
      .tx_msg_i           (class_tx_msg),
      .tx_ready_o         (class_tx_ready),
      .pick_valid_o       (pick_valid),
      .pick_held_o        (pick_held),
      .pick_msg_o         (pick_msg),
      .pick_kept_o        (pick_kept),
      .pick_spare_o       (pick_spare),
      .pick_ready_i       (pick_ready),
      .pick_placed_i      (pick_placed),
      .pack_slots_free_i  (pack_slots_free),
      .pack_link_ok_i     (pack_link_ok),
      .stream_bank_o      (stream_bank),
      .stream_staged_o    (stream_staged),
      .hdr_credit_valid_o (hdr_credit_valid),
      .hdr_credit_class_o (hdr_credit_class),
      .hdr_credit_count_o (hdr_credit_count),
      .hdr_credit_chosen_i(hdr_credit_chosen),
      .hdr_credit_take_i  (hdr_credit_take),
      .rx_msg_valid_i     (rx_msg_valid),
      .rx_msg_i           (rx_msg),
      .rx_credit_valid_i  (rx_credit_valid),
      .rx_credit_class_i  (rx_credit_class),
      .rx_credit_count_i  (rx_credit_count),
      .rx_link_valid_i    (rx_link_valid),
      .rx_link_i          (rx_link),
      .rx_class_ready_i   (class_rx_ready),
      .rx_class_first_i   (class_rx_first),
      .rx_stream_held_o   (rx_stream_held),
      .rx_valid_o         (class_rx_valid),
      .rx_msg_o           (class_rx_msg),
      .rxbuf_used_o       (rxbuf_used),
      .rxbuf_data_used_o  (rxbuf_data_used),
      .mirror_o           (credit_mirror),
      .rxbuf_overflow_o   (rxbuf_overflow)
  );

  // A flagged stream message is read ahead from the cycle after its write.
  assign rx_msg_stream = stream_msg_t'(rx_msg);
  assign rx_det_write  = rx_msg_valid && rx_msg_stream.head.cls == CLS_STREAM && rx_msg_stream.det;

  ag_proto u_proto (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .link_up_i            (link_up),
      .cold_start_i         (cold_start),
      .stream_en_i          (stream_en),
      .coh_en_i             (coh_en),
      .link_state_i         (train_status.state),
      .link_cold_i          (train_status.cold),
      .s_axis_tvalid_i      (s_axis_tvalid_i),
      .s_axis_tready_o      (s_axis_tready_o),
      .s_axis_tdata_i       (s_axis_tdata_i),
      .s_axis_tkeep_i       (s_axis_tkeep_i),
      .s_axis_tlast_i       (s_axis_tlast_i),
      .s_axis_tid_i         (s_axis_tid_i),
      .s_axis_tdest_i       (s_axis_tdest_i),
      .m_axis_tvalid_o      (m_axis_tvalid_o),
      .m_axis_tready_i      (m_axis_tready_i),
      .m_axis_tdata_o       (m_axis_tdata_o),
      .m_axis_tkeep_o       (m_axis_tkeep_o),
      .m_axis_tlast_o       (m_axis_tlast_o),
      .m_axis_tid_o         (m_axis_tid_o),
      .m_axis_tdest_o       (m_axis_tdest_o),
      .tx_valid_o           (class_tx_valid),
      .tx_msg_o             (class_tx_msg),
      .tx_ready_i           (class_tx_ready),
      .rx_class_ready_o     (class_rx_ready),
      .rx_class_first_o     (class_rx_first),
      .rx_stream_held_i     (rx_stream_held),
      .rx_det_write_i       (rx_det_write),
      .rx_valid_i           (class_rx_valid),
      .rx_msg_i             (class_rx_msg),
      .time_i               (time_o[31:0]),
      .det_cfg_i            (det_cfg),
      .det_open_i           (det_open_next),
      .det_mode_next_i      (det_next.det_mode),
      .det_slot_i           (det_slot),
      .det_bank_i           (stream_bank),
      .det_plain_i          (det_plain || stream_staged),
      .det_accept_o         (det_accept),
      .det_due_o            (det_due),
      .axi_en_i             (axi_en),
      .s_axi_awvalid_i      (s_axi_awvalid_i),
      .s_axi_awready_o      (s_axi_awready_o),
      .s_axi_awid_i         (s_axi_awid_i),
      .s_axi_awaddr_i       (s_axi_awaddr_i),
      .s_axi_awlen_i        (s_axi_awlen_i),
      .s_axi_awsize_i       (s_axi_awsize_i),
      .s_axi_awburst_i      (s_axi_awburst_i),
      .s_axi_awlock_i       (s_axi_awlock_i),
      .s_axi_awcache_i      (s_axi_awcache_i),
      .s_axi_awprot_i       (s_axi_awprot_i),
      .s_axi_awqos_i        (s_axi_awqos_i),
      .s_axi_awregion_i     (s_axi_awregion_i),
      .s_axi_wvalid_i       (s_axi_wvalid_i),
      .s_axi_wready_o       (s_axi_wready_o),
      .s_axi_wdata_i        (s_axi_wdata_i),
      .s_axi_wstrb_i        (s_axi_wstrb_i),
      .s_axi_wlast_i        (s_axi_wlast_i),
      .s_axi_bvalid_o       (s_axi_bvalid_o),
      .s_axi_bready_i       (s_axi_bready_i),
      .s_axi_bid_o          (s_axi_bid_o),
      .s_axi_bresp_o        (s_axi_bresp_o),
      .s_axi_arvalid_i      (s_axi_arvalid_i),
      .s_axi_arready_o      (s_axi_arready_o),
      .s_axi_arid_i         (s_axi_arid_i),
      .s_axi_araddr_i       (s_axi_araddr_i),
      .s_axi_arlen_i        (s_axi_arlen_i),
      .s_axi_arsize_i       (s_axi_arsize_i),
      .s_axi_arburst_i      (s_axi_arburst_i),
      .s_axi_arlock_i       (s_axi_arlock_i),
      .s_axi_arcache_i      (s_axi_arcache_i),
      .s_axi_arprot_i       (s_axi_arprot_i),
      .s_axi_arqos_i        (s_axi_arqos_i),
      .s_axi_arregion_i     (s_axi_arregion_i),
      .s_axi_rvalid_o       (s_axi_rvalid_o),
      .s_axi_rready_i       (s_axi_rready_i),
      .s_axi_rid_o          (s_axi_rid_o),
      .s_axi_rdata_o        (s_axi_rdata_o),
      .s_axi_rresp_o        (s_axi_rresp_o),
      .s_axi_rlast_o        (s_axi_rlast_o),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_awid_o         (m_axi_awid_o),
      .m_axi_awaddr_o       (m_axi_awaddr_o),
      .m_axi_awlen_o        (m_axi_awlen_o),
      .m_axi_awsize_o       (m_axi_awsize_o),
      .m_axi_awburst_o      (m_axi_awburst_o),
      .m_axi_awlock_o       (m_axi_awlock_o),
      .m_axi_awcache_o      (m_axi_awcache_o),
      .m_axi_awprot_o       (m_axi_awprot_o),
      .m_axi_awqos_o        (m_axi_awqos_o),
      .m_axi_awregion_o     (m_axi_awregion_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_wdata_o        (m_axi_wdata_o),
      .m_axi_wstrb_o        (m_axi_wstrb_o),
      .m_axi_wlast_o        (m_axi_wlast_o),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .m_axi_bid_i          (m_axi_bid_i),
      .m_axi_bresp_i        (m_axi_bresp_i),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_arid_o         (m_axi_arid_o),
      .m_axi_araddr_o       (m_axi_araddr_o),
      .m_axi_arlen_o        (m_axi_arlen_o),
      .m_axi_arsize_o       (m_axi_arsize_o),
      .m_axi_arburst_o      (m_axi_arburst_o),
      .m_axi_arlock_o       (m_axi_arlock_o),
      .m_axi_arcache_o      (m_axi_arcache_o),
      .m_axi_arprot_o       (m_axi_arprot_o),
      .m_axi_arqos_o        (m_axi_arqos_o),
      .m_axi_arregion_o     (m_axi_arregion_o),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .coh_req_tx_valid_i   (coh_req_tx_valid_i),
      .coh_req_tx_ready_o   (coh_req_tx_ready_o),
      .coh_req_tx_payload_i (coh_req_tx_payload_i),
      .coh_req_tx_has_data_i(coh_req_tx_has_data_i),
      .coh_req_tx_data_i    (coh_req_tx_data_i),
      .coh_req_rx_valid_o   (coh_req_rx_valid_o),
      .coh_req_rx_ready_i   (coh_req_rx_ready_i),
      .coh_req_rx_payload_o (coh_req_rx_payload_o),
      .coh_req_rx_has_data_o(coh_req_rx_has_data_o),
      .coh_req_rx_data_o    (coh_req_rx_data_o),
      .coh_snp_tx_valid_i   (coh_snp_tx_valid_i),
      .coh_snp_tx_ready_o   (coh_snp_tx_ready_o),
      .coh_snp_tx_payload_i (coh_snp_tx_payload_i),
      .coh_snp_tx_has_data_i(coh_snp_tx_has_data_i),
      .coh_snp_tx_data_i    (coh_snp_tx_data_i),
      .coh_snp_rx_valid_o   (coh_snp_rx_valid_o),
      .coh_snp_rx_ready_i   (coh_snp_rx_ready_i),
      .coh_snp_rx_payload_o (coh_snp_rx_payload_o),
      .coh_snp_rx_has_data_o(coh_snp_rx_has_data_o),
      .coh_snp_rx_data_o    (coh_snp_rx_data_o),
      .coh_rsp_tx_valid_i   (coh_rsp_tx_valid_i),
      .coh_rsp_tx_ready_o   (coh_rsp_tx_ready_o),
      .coh_rsp_tx_payload_i (coh_rsp_tx_payload_i),
      .coh_rsp_tx_has_data_i(coh_rsp_tx_has_data_i),
      .coh_rsp_tx_data_i    (coh_rsp_tx_data_i),
      .coh_rsp_rx_valid_o   (coh_rsp_rx_valid_o),
      .coh_rsp_rx_ready_i   (coh_rsp_rx_ready_i),
      .coh_rsp_rx_payload_o (coh_rsp_rx_payload_o),
      .coh_rsp_rx_has_data_o(coh_rsp_rx_has_data_o),
      .coh_rsp_rx_data_o    (coh_rsp_rx_data_o),
      .stream_drop_o        (stream_drop),
      .stream_abort_o       (stream_abort),
      .stream_late_o        (det_late),
      .coh_lost_o           (coh_lost),
      .axi_down_o           (axi_down),
      .axi_slverr_o         (axi_slverr),
      .axi_wfill_o          (axi_wfill),
      .axi_resp_drop_o      (axi_resp_drop)
  );

  // ASSERTIONS
  `AG_ASSERT_KNOWN(SbValidKnown, sb_tx_valid_o, clk_i, rst_n)
  `AG_ASSERT_KNOWN(AxisValidKnown, m_axis_tvalid_o, clk_i, rst_n)

endmodule
