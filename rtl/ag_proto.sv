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
    // verilator lint_off UNUSEDSIGNAL
    input logic [NumClasses-1:0] tx_ready_i,  // AXI class bits unused until the bridge exists
    // verilator lint_on UNUSEDSIGNAL
    output logic [NumClasses-1:0] rx_class_ready_o,
    input logic rx_valid_i,
    input msg_t rx_msg_i,

    // verilator lint_off UNUSEDSIGNAL
    // The AXI ports are placeholders until the bridge is built, so their inputs are not read.
    input logic axi_en_i,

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
    // verilator lint_on UNUSEDSIGNAL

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
    output logic [3:0] coh_lost_o       // coherence messages dropped this cycle
);

  `include "ag_assert.svh"

  localparam int unsigned StreamTxDepth = 4;
  localparam int unsigned StreamRxDepth = 4;
  localparam int unsigned CohTxDepth = 2;
  localparam int unsigned CohRxDepth = 4;
  localparam int unsigned CohLostW = $clog2(CohTxDepth + 2);

  msg_class_e rx_class;

  // class field of the message head
  assign rx_class                       = msg_class_e'(rx_msg_i[ClassW-1:0]);

  // AXI PORTS, LATER WORK: held idle
  assign tx_valid_o[CLS_B:CLS_AW]       = '0;
  assign tx_msg_o[CLS_B:CLS_AW]         = '0;
  assign rx_class_ready_o[CLS_B:CLS_AW] = '0;
  assign s_axi_awready_o                = '0;
  assign s_axi_wready_o                 = '0;
  assign s_axi_bvalid_o                 = '0;
  assign s_axi_bid_o                    = '0;
  assign s_axi_bresp_o                  = '0;
  assign s_axi_arready_o                = '0;
  assign s_axi_rvalid_o                 = '0;
  assign s_axi_rid_o                    = '0;
  assign s_axi_rdata_o                  = '0;
  assign s_axi_rresp_o                  = '0;
  assign s_axi_rlast_o                  = '0;
  assign m_axi_awvalid_o                = '0;
  assign m_axi_awid_o                   = '0;
  assign m_axi_awaddr_o                 = '0;
  assign m_axi_awlen_o                  = '0;
  assign m_axi_awsize_o                 = '0;
  assign m_axi_awburst_o                = '0;
  assign m_axi_awlock_o                 = '0;
  assign m_axi_awcache_o                = '0;
  assign m_axi_awprot_o                 = '0;
  assign m_axi_awqos_o                  = '0;
  assign m_axi_awregion_o               = '0;
  assign m_axi_wvalid_o                 = '0;
  assign m_axi_wdata_o                  = '0;
  assign m_axi_wstrb_o                  = '0;
  assign m_axi_wlast_o                  = '0;
  assign m_axi_bready_o                 = '0;
  assign m_axi_arvalid_o                = '0;
  assign m_axi_arid_o                   = '0;
  assign m_axi_araddr_o                 = '0;
  assign m_axi_arlen_o                  = '0;
  assign m_axi_arsize_o                 = '0;
  assign m_axi_arburst_o                = '0;
  assign m_axi_arlock_o                 = '0;
  assign m_axi_arcache_o                = '0;
  assign m_axi_arprot_o                 = '0;
  assign m_axi_arqos_o                  = '0;
  assign m_axi_arregion_o               = '0;
  assign m_axi_rready_o                 = '0;

  // STREAM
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
      .drop_o         (stream_drop_o),
      .abort_o        (stream_abort_o)
  );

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
  `AG_ASSERT(RxOnlyReadyClass,
             rx_valid_i |-> rx_class inside {CLS_STREAM, CLS_CREQ, CLS_CSNP, CLS_CRSP})
  logic axi_active;

  assign axi_active = s_axi_awready_o || s_axi_wready_o || s_axi_arready_o || s_axi_bvalid_o
                      || s_axi_rvalid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o
                      || m_axi_bready_o || m_axi_rready_o;

  `AG_ASSERT(AxiIdle, !axi_active)
  `AG_ASSERT_KNOWN(TxValidKnown, tx_valid_o)
  `AG_ASSERT_KNOWN(RxReadyKnown, rx_class_ready_o)

endmodule
