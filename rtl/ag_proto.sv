// Protocol ports: AXI4 subordinate and manager, AXI4-Stream, coherence.
module ag_proto
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic cold_start_i,
    input logic stream_en_i,
    input logic coh_en_i,
    input logic axi_en_i,
    input link_state_e link_state_i,
    input logic link_cold_i,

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

    // AG_ARB
    output logic [NumClasses-1:0] tx_valid_o,
    output msg_t [NumClasses-1:0] tx_msg_o,
    input logic [NumClasses-1:0] tx_ready_i,
    output logic [NumClasses-1:0] rx_class_ready_o,
    output logic [NumClasses-1:0] rx_class_first_o,  // read ahead of the round robin
    input logic rx_stream_held_i,  // the receive buffer holds a stream message
    input logic rx_det_write_i,  // flagged stream message written into the receive buffer
    input logic rx_valid_i,
    input msg_t rx_msg_i,

    // TIME
    input logic [31:0] time_i,

    // DETERMINISTIC STREAM SENDING
    input  det_cfg_t                   det_cfg_i,
    input  logic                       det_open_i,
    input  logic                       det_mode_next_i,
    input  logic                       det_slot_i,
    input  logic     [StreamBankW-1:0] det_bank_i,
    input  logic                       det_plain_i,
    output logic                       det_accept_o,
    output logic     [           31:0] det_due_o,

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

    // EVENTS
    output logic [2:0] stream_drop_o,   // input beats dropped this cycle
    output logic       stream_abort_o,  // output packet ended by an abort beat
    output logic       stream_late_o,   // flagged stream beat presented after its due cycle
    output logic [3:0] coh_lost_o,      // coherence messages dropped this cycle
    output logic       axi_down_o,      // link down for good, subordinate answers SLVERR
    output logic [1:0] axi_slverr_o,    // subordinate transactions completed with SLVERR
    output logic       axi_wfill_o,     // manager W beat with zero strobes
    output logic [3:0] axi_resp_drop_o  // manager R beats and B dropped
);

  `include "ag_assert.svh"

  localparam int unsigned StreamTxDepth = 4;
  localparam int unsigned StreamRxDepth = 4;
  localparam int unsigned CohTxDepth = 2;
  localparam int unsigned CohRxDepth = 4;
  localparam int unsigned CohLostW = $clog2(CohTxDepth + 2);

  msg_class_e rx_class;

  // class field of the message head
  assign rx_class = msg_class_e'(rx_msg_i[ClassW-1:0]);

  // AXI4 SUBORDINATE
  logic link_dead;

  assign link_dead = !link_up_i
                     && (link_state_i == LS_DISABLED || (link_state_i == LS_BACKOFF && link_cold_i));

  ag_axi_sub u_axi_sub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .cold_start_i    (cold_start_i),
      .dead_i          (link_dead),
      .enable_i        (axi_en_i),
      .s_axi_awvalid_i (s_axi_awvalid_i),
      .s_axi_awready_o (s_axi_awready_o),
      .s_axi_awid_i    (s_axi_awid_i),
      .s_axi_awaddr_i  (s_axi_awaddr_i),
      .s_axi_awlen_i   (s_axi_awlen_i),
      .s_axi_awsize_i  (s_axi_awsize_i),
      .s_axi_awburst_i (s_axi_awburst_i),
      .s_axi_awlock_i  (s_axi_awlock_i),
      .s_axi_awcache_i (s_axi_awcache_i),
      .s_axi_awprot_i  (s_axi_awprot_i),
      .s_axi_awqos_i   (s_axi_awqos_i),
      .s_axi_awregion_i(s_axi_awregion_i),
      .s_axi_wvalid_i  (s_axi_wvalid_i),
      .s_axi_wready_o  (s_axi_wready_o),
      .s_axi_wdata_i   (s_axi_wdata_i),
      .s_axi_wstrb_i   (s_axi_wstrb_i),
      .s_axi_wlast_i   (s_axi_wlast_i),
      .s_axi_bvalid_o  (s_axi_bvalid_o),
      .s_axi_bready_i  (s_axi_bready_i),
      .s_axi_bid_o     (s_axi_bid_o),
      .s_axi_bresp_o   (s_axi_bresp_o),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (s_axi_arready_o),
      .s_axi_arid_i    (s_axi_arid_i),
      .s_axi_araddr_i  (s_axi_araddr_i),
      .s_axi_arlen_i   (s_axi_arlen_i),
      .s_axi_arsize_i  (s_axi_arsize_i),
      .s_axi_arburst_i (s_axi_arburst_i),
      .s_axi_arlock_i  (s_axi_arlock_i),
      .s_axi_arcache_i (s_axi_arcache_i),
      .s_axi_arprot_i  (s_axi_arprot_i),
      .s_axi_arqos_i   (s_axi_arqos_i),
      .s_axi_arregion_i(s_axi_arregion_i),
      .s_axi_rvalid_o  (s_axi_rvalid_o),
      .s_axi_rready_i  (s_axi_rready_i),
      .s_axi_rid_o     (s_axi_rid_o),
      .s_axi_rdata_o   (s_axi_rdata_o),
      .s_axi_rresp_o   (s_axi_rresp_o),
      .s_axi_rlast_o   (s_axi_rlast_o),
      .aw_valid_o      (tx_valid_o[CLS_AW]),
      .aw_msg_o        (tx_msg_o[CLS_AW]),
      .aw_ready_i      (tx_ready_i[CLS_AW]),
      .w_valid_o       (tx_valid_o[CLS_W]),
      .w_msg_o         (tx_msg_o[CLS_W]),
      .w_ready_i       (tx_ready_i[CLS_W]),
      .ar_valid_o      (tx_valid_o[CLS_AR]),
      .ar_msg_o        (tx_msg_o[CLS_AR]),
      .ar_ready_i      (tx_ready_i[CLS_AR]),
      .r_class_ready_o (rx_class_ready_o[CLS_R]),
      .r_valid_i       (rx_valid_i && rx_class == CLS_R),
      .r_msg_i         (rx_msg_i),
      .b_class_ready_o (rx_class_ready_o[CLS_B]),
      .b_valid_i       (rx_valid_i && rx_class == CLS_B),
      .b_msg_i         (rx_msg_i),
      .down_o          (axi_down_o),
      .slverr_o        (axi_slverr_o)
  );

  // AXI4 MANAGER
  ag_axi_mgr u_axi_mgr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cold_start_i    (cold_start_i),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
      .m_axi_awregion_o(m_axi_awregion_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arlock_o  (m_axi_arlock_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arqos_o   (m_axi_arqos_o),
      .m_axi_arregion_o(m_axi_arregion_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .aw_class_ready_o(rx_class_ready_o[CLS_AW]),
      .aw_valid_i      (rx_valid_i && rx_class == CLS_AW),
      .aw_msg_i        (rx_msg_i),
      .w_class_ready_o (rx_class_ready_o[CLS_W]),
      .w_valid_i       (rx_valid_i && rx_class == CLS_W),
      .w_msg_i         (rx_msg_i),
      .ar_class_ready_o(rx_class_ready_o[CLS_AR]),
      .ar_valid_i      (rx_valid_i && rx_class == CLS_AR),
      .ar_msg_i        (rx_msg_i),
      .r_valid_o       (tx_valid_o[CLS_R]),
      .r_msg_o         (tx_msg_o[CLS_R]),
      .r_ready_i       (tx_ready_i[CLS_R]),
      .b_valid_o       (tx_valid_o[CLS_B]),
      .b_msg_o         (tx_msg_o[CLS_B]),
      .b_ready_i       (tx_ready_i[CLS_B]),
      .wfill_o         (axi_wfill_o),
      .resp_drop_o     (axi_resp_drop_o)
  );

  // STREAM
  logic stream_first;

  ag_stream #(
      .TxDepth(StreamTxDepth),
      .RxDepth(StreamRxDepth)
  ) u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_up_i      (link_up_i),
      .cold_start_i   (cold_start_i),
      .enable_i       (stream_en_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tid_i   (s_axis_tid_i),
      .s_axis_tdest_i (s_axis_tdest_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tid_o   (m_axis_tid_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .tx_valid_o     (tx_valid_o[CLS_STREAM]),
      .tx_msg_o       (tx_msg_o[CLS_STREAM]),
      .tx_ready_i     (tx_ready_i[CLS_STREAM]),
      .rx_ready_o     (rx_class_ready_o[CLS_STREAM]),
      .rx_valid_i     (rx_valid_i && rx_class == CLS_STREAM),
      .rx_msg_i       (rx_msg_i),
      .time_i         (time_i),
      .rx_det_write_i (rx_det_write_i),
      .rx_held_i      (rx_stream_held_i),
      .rx_first_o     (stream_first),
      .det_cfg_i      (det_cfg_i),
      .det_open_i     (det_open_i),
      .det_mode_next_i(det_mode_next_i),
      .det_slot_i     (det_slot_i),
      .det_bank_i     (det_bank_i),
      .det_plain_i    (det_plain_i),
      .det_accept_o   (det_accept_o),
      .det_due_o      (det_due_o),
      .drop_o         (stream_drop_o),
      .abort_o        (stream_abort_o),
      .late_o         (stream_late_o)
  );

  // only the deterministic stream reads ahead
  assign rx_class_first_o = NumClasses'(stream_first) << CLS_STREAM;

  // COHERENCE
  logic [CohLostW-1:0] req_lost;
  logic [CohLostW-1:0] snp_lost;
  logic [CohLostW-1:0] rsp_lost;

  ag_coh_class #(
      .Class  (CLS_CREQ),
      .TxDepth(CohTxDepth),
      .RxDepth(CohRxDepth)
  ) u_coh_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up_i),
      .cold_start_i (cold_start_i),
      .enable_i     (coh_en_i),
      .tx_valid_i   (coh_req_tx_valid_i),
      .tx_ready_o   (coh_req_tx_ready_o),
      .tx_payload_i (coh_req_tx_payload_i),
      .tx_has_data_i(coh_req_tx_has_data_i),
      .tx_data_i    (coh_req_tx_data_i),
      .rx_valid_o   (coh_req_rx_valid_o),
      .rx_ready_i   (coh_req_rx_ready_i),
      .rx_payload_o (coh_req_rx_payload_o),
      .rx_has_data_o(coh_req_rx_has_data_o),
      .rx_data_o    (coh_req_rx_data_o),
      .queue_valid_o(tx_valid_o[CLS_CREQ]),
      .queue_msg_o  (tx_msg_o[CLS_CREQ]),
      .queue_ready_i(tx_ready_i[CLS_CREQ]),
      .class_ready_o(rx_class_ready_o[CLS_CREQ]),
      .class_valid_i(rx_valid_i && rx_class == CLS_CREQ),
      .class_msg_i  (rx_msg_i),
      .lost_o       (req_lost)
  );

  ag_coh_class #(
      .Class  (CLS_CSNP),
      .TxDepth(CohTxDepth),
      .RxDepth(CohRxDepth)
  ) u_coh_snp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up_i),
      .cold_start_i (cold_start_i),
      .enable_i     (coh_en_i),
      .tx_valid_i   (coh_snp_tx_valid_i),
      .tx_ready_o   (coh_snp_tx_ready_o),
      .tx_payload_i (coh_snp_tx_payload_i),
      .tx_has_data_i(coh_snp_tx_has_data_i),
      .tx_data_i    (coh_snp_tx_data_i),
      .rx_valid_o   (coh_snp_rx_valid_o),
      .rx_ready_i   (coh_snp_rx_ready_i),
      .rx_payload_o (coh_snp_rx_payload_o),
      .rx_has_data_o(coh_snp_rx_has_data_o),
      .rx_data_o    (coh_snp_rx_data_o),
      .queue_valid_o(tx_valid_o[CLS_CSNP]),
      .queue_msg_o  (tx_msg_o[CLS_CSNP]),
      .queue_ready_i(tx_ready_i[CLS_CSNP]),
      .class_ready_o(rx_class_ready_o[CLS_CSNP]),
      .class_valid_i(rx_valid_i && rx_class == CLS_CSNP),
      .class_msg_i  (rx_msg_i),
      .lost_o       (snp_lost)
  );

  ag_coh_class #(
      .Class  (CLS_CRSP),
      .TxDepth(CohTxDepth),
      .RxDepth(CohRxDepth)
  ) u_coh_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up_i),
      .cold_start_i (cold_start_i),
      .enable_i     (coh_en_i),
      .tx_valid_i   (coh_rsp_tx_valid_i),
      .tx_ready_o   (coh_rsp_tx_ready_o),
      .tx_payload_i (coh_rsp_tx_payload_i),
      .tx_has_data_i(coh_rsp_tx_has_data_i),
      .tx_data_i    (coh_rsp_tx_data_i),
      .rx_valid_o   (coh_rsp_rx_valid_o),
      .rx_ready_i   (coh_rsp_rx_ready_i),
      .rx_payload_o (coh_rsp_rx_payload_o),
      .rx_has_data_o(coh_rsp_rx_has_data_o),
      .rx_data_o    (coh_rsp_rx_data_o),
      .queue_valid_o(tx_valid_o[CLS_CRSP]),
      .queue_msg_o  (tx_msg_o[CLS_CRSP]),
      .queue_ready_i(tx_ready_i[CLS_CRSP]),
      .class_ready_o(rx_class_ready_o[CLS_CRSP]),
      .class_valid_i(rx_valid_i && rx_class == CLS_CRSP),
      .class_msg_i  (rx_msg_i),
      .lost_o       (rsp_lost)
  );

  assign coh_lost_o = 4'(req_lost) + 4'(snp_lost) + 4'(rsp_lost);

  // ASSERTIONS
  `AG_ASSERT(RxOnlyTrafficClass, rx_valid_i |-> 32'(rx_class) < NumClasses)
  `AG_ASSERT_KNOWN(TxValidKnown, tx_valid_o)
  `AG_ASSERT_KNOWN(RxReadyKnown, rx_class_ready_o)

endmodule
