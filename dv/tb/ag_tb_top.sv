module ag_tb_top;
  import ag_pkg::*;
  import ag_tb_pkg::*;

  localparam int unsigned DieA = 0;
  localparam int unsigned DieB = 1;
  localparam int unsigned NumDies = 2;
  localparam int unsigned ResetQuiet = 3;    // release cycle and two synchronizer cycles

  // CLOCK AND RESETS
  logic clk;
  logic rst_n[NumDies];
  longint unsigned cycle;
  longint unsigned reset_release[NumDies];
  bit check_ports;
  bit axi_ready_check[NumDies];   // the link is never down for good in this part of the test
  bit irq_allowed[NumDies];

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // LANES AND SIDEBAND
  logic [NumLanes-1:0][LaneW-1:0] lane_tx[NumDies];
  logic [NumLanes-1:0][LaneW-1:0] lane_rx[NumDies];
  logic sb_tx_valid[NumDies];
  logic sb_tx_ready[NumDies];
  logic [SbW-1:0] sb_tx_data[NumDies];
  logic sb_rx_valid[NumDies];
  logic [SbW-1:0] sb_rx_data[NumDies];

  ag_tb_phy u_phy (
    .clk_i          (clk),
    .a_lane_tx_i    (lane_tx[DieA]),
    .a_lane_rx_o    (lane_rx[DieA]),
    .b_lane_tx_i    (lane_tx[DieB]),
    .b_lane_rx_o    (lane_rx[DieB]),
    .a_sb_tx_valid_i(sb_tx_valid[DieA]),
    .a_sb_tx_ready_o(sb_tx_ready[DieA]),
    .a_sb_tx_data_i (sb_tx_data[DieA]),
    .a_sb_rx_valid_o(sb_rx_valid[DieA]),
    .a_sb_rx_data_o (sb_rx_data[DieA]),
    .b_sb_tx_valid_i(sb_tx_valid[DieB]),
    .b_sb_tx_ready_o(sb_tx_ready[DieB]),
    .b_sb_tx_data_i (sb_tx_data[DieB]),
    .b_sb_rx_valid_o(sb_rx_valid[DieB]),
    .b_sb_rx_data_o (sb_rx_data[DieB])
  );

  // credit codes of the messages each die's ports deliver, one bit per code and cycle
  logic [NumCreditCodes-1:0] delivered[NumDies];

  ag_tb_mon #(
    .Dir(0)
  ) u_mon_ab (
    .clk_i      (clk),
    .rst_ni     (rst_n[DieA]),
    .lane_i     (lane_tx[DieA]),
    .delivered_i(delivered[DieA])
  );

  ag_tb_mon #(
    .Dir(1)
  ) u_mon_ba (
    .clk_i      (clk),
    .rst_ni     (rst_n[DieB]),
    .lane_i     (lane_tx[DieB]),
    .delivered_i(delivered[DieB])
  );

  // DIES
  for (genvar die = 0; die < NumDies; die++) begin : g_die
    // APB
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
    logic        irq;

    // AXI4, subordinate port s_axi_* and manager port m_axi_*
    logic         s_awvalid;
    logic         s_awready;
    logic [7:0]   s_awid;
    logic [63:0]  s_awaddr;
    logic [7:0]   s_awlen;
    logic [2:0]   s_awsize;
    logic [1:0]   s_awburst;
    logic         s_awlock;
    logic [3:0]   s_awcache;
    logic [2:0]   s_awprot;
    logic [3:0]   s_awqos;
    logic [3:0]   s_awregion;
    logic         s_wvalid;
    logic         s_wready;
    logic [511:0] s_wdata;
    logic [63:0]  s_wstrb;
    logic         s_wlast;
    logic         s_bvalid;
    logic         s_bready;
    logic [7:0]   s_bid;
    logic [1:0]   s_bresp;
    logic         s_arvalid;
    logic         s_arready;
    logic [7:0]   s_arid;
    logic [63:0]  s_araddr;
    logic [7:0]   s_arlen;
    logic [2:0]   s_arsize;
    logic [1:0]   s_arburst;
    logic         s_arlock;
    logic [3:0]   s_arcache;
    logic [2:0]   s_arprot;
    logic [3:0]   s_arqos;
    logic [3:0]   s_arregion;
    logic         s_rvalid;
    logic         s_rready;
    logic [7:0]   s_rid;
    logic [511:0] s_rdata;
    logic [1:0]   s_rresp;
    logic         s_rlast;

    logic         m_awvalid;
    logic         m_awready;
    logic [7:0]   m_awid;
    logic [63:0]  m_awaddr;
    logic [7:0]   m_awlen;
    logic [2:0]   m_awsize;
    logic [1:0]   m_awburst;
    logic         m_awlock;
    logic [3:0]   m_awcache;
    logic [2:0]   m_awprot;
    logic [3:0]   m_awqos;
    logic [3:0]   m_awregion;
    logic         m_wvalid;
    logic         m_wready;
    logic [511:0] m_wdata;
    logic [63:0]  m_wstrb;
    logic         m_wlast;
    logic         m_bvalid;
    logic         m_bready;
    logic [7:0]   m_bid;
    logic [1:0]   m_bresp;
    logic         m_arvalid;
    logic         m_arready;
    logic [7:0]   m_arid;
    logic [63:0]  m_araddr;
    logic [7:0]   m_arlen;
    logic [2:0]   m_arsize;
    logic [1:0]   m_arburst;
    logic         m_arlock;
    logic [3:0]   m_arcache;
    logic [2:0]   m_arprot;
    logic [3:0]   m_arqos;
    logic [3:0]   m_arregion;
    logic         m_rvalid;
    logic         m_rready;
    logic [7:0]   m_rid;
    logic [511:0] m_rdata;
    logic [1:0]   m_rresp;
    logic         m_rlast;

    // STREAM
    logic         s_tvalid;
    logic         s_tready;
    logic [511:0] s_tdata;
    logic [63:0]  s_tkeep;
    logic         s_tlast;
    logic [7:0]   s_tid;
    logic [7:0]   s_tdest;
    logic         m_tvalid;
    logic         m_tready;
    logic [511:0] m_tdata;
    logic [63:0]  m_tkeep;
    logic         m_tlast;
    logic [7:0]   m_tid;
    logic [7:0]   m_tdest;

    // COHERENCE, index 0 request, 1 snoop, 2 response
    logic                   c_tx_valid[3];
    logic                   c_tx_ready[3];
    logic [CohPayloadW-1:0] c_tx_payload[3];
    logic                   c_tx_has_data[3];
    logic [511:0]           c_tx_data[3];
    logic                   c_rx_valid[3];
    logic                   c_rx_ready[3];
    logic [CohPayloadW-1:0] c_rx_payload[3];
    logic                   c_rx_has_data[3];
    logic [511:0]           c_rx_data[3];

    logic [StampW-1:0] time_now;

`ifdef AG_TB_NETLIST_A
    // Die A runs the synthesized netlist, whose modules carry a prefix of their own beside the RTL of die B.
    if (die == DieA) begin : g_netlist
      `AG_TB_NETLIST_A u_top (
`include "ag_tb_die_ports.svh"
      );
    end else begin : g_rtl
      ag_top u_top (
`include "ag_tb_die_ports.svh"
      );
    end
`else
    ag_top u_top (
`include "ag_tb_die_ports.svh"
    );
`endif

    ag_tb_apb #(
      .Name(die == 0 ? "A" : "B")
    ) u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
    );

    ag_tb_stream_src #(
      .Dir(die)
    ) u_stream_src (
      .clk_i   (clk),
      .rst_ni  (rst_n[die]),
      .tvalid_o(s_tvalid),
      .tready_i(s_tready),
      .tdata_o (s_tdata),
      .tkeep_o (s_tkeep),
      .tlast_o (s_tlast),
      .tid_o   (s_tid),
      .tdest_o (s_tdest)
    );

    ag_tb_stream_sink #(
      .Dir(1 - die)
    ) u_stream_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n[die]),
      .tvalid_i(m_tvalid),
      .tready_o(m_tready),
      .tdata_i (m_tdata),
      .tkeep_i (m_tkeep),
      .tlast_i (m_tlast),
      .tid_i   (m_tid),
      .tdest_i (m_tdest)
    );

    ag_tb_axi_mgr #(
      .Dir(die)
    ) u_axi_mgr (
      .clk_i     (clk),
      .rst_ni    (rst_n[die]),
      .awvalid_o (s_awvalid),
      .awready_i (s_awready),
      .awid_o    (s_awid),
      .awaddr_o  (s_awaddr),
      .awlen_o   (s_awlen),
      .awsize_o  (s_awsize),
      .awburst_o (s_awburst),
      .awlock_o  (s_awlock),
      .awcache_o (s_awcache),
      .awprot_o  (s_awprot),
      .awqos_o   (s_awqos),
      .awregion_o(s_awregion),
      .wvalid_o  (s_wvalid),
      .wready_i  (s_wready),
      .wdata_o   (s_wdata),
      .wstrb_o   (s_wstrb),
      .wlast_o   (s_wlast),
      .bvalid_i  (s_bvalid),
      .bready_o  (s_bready),
      .bid_i     (s_bid),
      .bresp_i   (s_bresp),
      .arvalid_o (s_arvalid),
      .arready_i (s_arready),
      .arid_o    (s_arid),
      .araddr_o  (s_araddr),
      .arlen_o   (s_arlen),
      .arsize_o  (s_arsize),
      .arburst_o (s_arburst),
      .arlock_o  (s_arlock),
      .arcache_o (s_arcache),
      .arprot_o  (s_arprot),
      .arqos_o   (s_arqos),
      .arregion_o(s_arregion),
      .rvalid_i  (s_rvalid),
      .rready_o  (s_rready),
      .rid_i     (s_rid),
      .rdata_i   (s_rdata),
      .rresp_i   (s_rresp),
      .rlast_i   (s_rlast)
    );

    ag_tb_axi_mem #(
      .Dir(1 - die)
    ) u_axi_mem (
      .clk_i     (clk),
      .rst_ni    (rst_n[die]),
      .awvalid_i (m_awvalid),
      .awready_o (m_awready),
      .awid_i    (m_awid),
      .awaddr_i  (m_awaddr),
      .awlen_i   (m_awlen),
      .awsize_i  (m_awsize),
      .awburst_i (m_awburst),
      .awlock_i  (m_awlock),
      .awcache_i (m_awcache),
      .awprot_i  (m_awprot),
      .awqos_i   (m_awqos),
      .awregion_i(m_awregion),
      .wvalid_i  (m_wvalid),
      .wready_o  (m_wready),
      .wdata_i   (m_wdata),
      .wstrb_i   (m_wstrb),
      .wlast_i   (m_wlast),
      .bvalid_o  (m_bvalid),
      .bready_i  (m_bready),
      .bid_o     (m_bid),
      .bresp_o   (m_bresp),
      .arvalid_i (m_arvalid),
      .arready_o (m_arready),
      .arid_i    (m_arid),
      .araddr_i  (m_araddr),
      .arlen_i   (m_arlen),
      .arsize_i  (m_arsize),
      .arburst_i (m_arburst),
      .arlock_i  (m_arlock),
      .arcache_i (m_arcache),
      .arprot_i  (m_arprot),
      .arqos_i   (m_arqos),
      .arregion_i(m_arregion),
      .rvalid_o  (m_rvalid),
      .rready_i  (m_rready),
      .rid_o     (m_rid),
      .rdata_o   (m_rdata),
      .rresp_o   (m_rresp),
      .rlast_o   (m_rlast)
    );

    for (genvar c = 0; c < 3; c++) begin : g_coh
      ag_tb_coh_src #(
        .Dir (die),
        .Chan(ChReq + c)
      ) u_src (
        .clk_i     (clk),
        .rst_ni    (rst_n[die]),
        .valid_o   (c_tx_valid[c]),
        .ready_i   (c_tx_ready[c]),
        .payload_o (c_tx_payload[c]),
        .has_data_o(c_tx_has_data[c]),
        .data_o    (c_tx_data[c])
      );

      ag_tb_coh_sink #(
        .Dir (1 - die),
        .Chan(ChReq + c)
      ) u_sink (
        .clk_i     (clk),
        .rst_ni    (rst_n[die]),
        .valid_i   (c_rx_valid[c]),
        .ready_o   (c_rx_ready[c]),
        .payload_i (c_rx_payload[c]),
        .has_data_i(c_rx_has_data[c]),
        .data_i    (c_rx_data[c])
      );
    end

    // DELIVERIES BY CREDIT CODE
    // Requests arrive on the manager port and responses on the subordinate port. An abort beat of the stream
    // comes from the die itself and owes nothing.
    assign delivered[die][CLS_AW] = m_awvalid && m_awready;
    assign delivered[die][CLS_W] = m_wvalid && m_wready;
    assign delivered[die][CLS_AR] = m_arvalid && m_arready;
    assign delivered[die][CLS_R] = s_rvalid && s_rready;
    assign delivered[die][CLS_B] = s_bvalid && s_bready;
    assign delivered[die][CLS_STREAM] = m_tvalid && m_tready && !(m_tlast && m_tkeep == '0);
    for (genvar c = 0; c < 3; c++) begin : g_coh_owed
      assign delivered[die][int'(CLS_CREQ)+c] = c_rx_valid[c] && c_rx_ready[c];
      assign delivered[die][int'(CLS_CREQ)+c+3] = c_rx_valid[c] && c_rx_ready[c] && c_rx_has_data[c];
    end

    // PORT CHECKS
    logic axi_handshakes_low;
    logic axi_outputs_zero;
    assign axi_handshakes_low = !s_awready && !s_wready && !s_arready && !s_bvalid && !s_rvalid && !m_awvalid &&
                                !m_wvalid && !m_arvalid && !m_bready && !m_rready;
    assign axi_outputs_zero = axi_handshakes_low && {s_bid, s_bresp, s_rid, s_rdata, s_rresp, s_rlast} == '0 &&
                              {m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awlock, m_awcache, m_awprot,
                               m_awqos, m_awregion, m_wdata, m_wstrb, m_wlast, m_arid, m_araddr, m_arlen,
                               m_arsize, m_arburst, m_arlock, m_arcache, m_arprot, m_arqos, m_arregion} == '0;
    logic handshake_outputs_low;
    assign handshake_outputs_low = !pready && !s_tready && !m_tvalid && !irq && !sb_tx_valid[die] &&
                                   lane_tx[die] == '0 &&
                                   !c_tx_ready[0] && !c_tx_ready[1] && !c_tx_ready[2] &&
                                   !c_rx_valid[0] && !c_rx_valid[1] && !c_rx_valid[2];

    // acceptance needs the link up, so flits on the die's own lanes; a few cycles of grace cover registered ready
    int unsigned off_flit;
    assign off_flit = (die == 0) ? u_mon_ab.off_flit : u_mon_ba.off_flit;

    // u_time checks the time counter
    always @(posedge clk) begin
      if (check_ports && !irq_allowed[die] && irq !== 1'b0)
        tb_error($sformatf("die %s: irq_o high with no interrupt enabled", die ? "B" : "A"));
    end

    always @(posedge clk) begin
      // the tail of a packet cut by a cold link-up is taken while the link is down
      if (check_ports && rst_n[die] && off_flit > 8 &&
          ((s_tready && !(model.in_open[die] && model.in_pkt_droppable[die])) ||
           c_tx_ready[0] || c_tx_ready[1] || c_tx_ready[2]))
        tb_error($sformatf("die %s: stream or coherence input ready while its lanes carry no flits", die ? "B" : "A"));
      // While the link is down for good the subordinate port takes requests and answers them with SLVERR, so
      // only tests that keep the link from that state check the request readies.
      if (check_ports && rst_n[die] && off_flit > 8 && axi_ready_check[die] && (s_awready || s_arready))
        tb_error($sformatf("die %s: AXI AWREADY or ARREADY high while its lanes carry no flits", die ? "B" : "A"));
      if (check_ports && (!rst_n[die] || cycle < reset_release[die] + longint'(ResetQuiet)) &&
          axi_outputs_zero !== 1'b1)
        tb_error($sformatf("die %s in reset: AXI outputs not low and zero (handshakes low %0b)", die ? "B" : "A",
                           axi_handshakes_low));
      if (check_ports && (!rst_n[die] || cycle < reset_release[die] + longint'(ResetQuiet)) &&
          handshake_outputs_low !== 1'b1)
        tb_error($sformatf({"die %s in reset: pready=%0b s_axis_tready=%0b m_axis_tvalid=%0b irq=%0b sb_tx_valid=%0b ",
                            "lanes=%0b coh tx_ready=%0b%0b%0b rx_valid=%0b%0b%0b"}, die ? "B" : "A", pready, s_tready,
                           m_tvalid, irq, sb_tx_valid[die], lane_tx[die] != '0, c_tx_ready[0], c_tx_ready[1],
                           c_tx_ready[2], c_rx_valid[0], c_rx_valid[1], c_rx_valid[2]));
    end
  end

  // DETERMINISTIC LATENCY CHECKS, one per direction
  `define AG_DET_CHECK(NAME, TX, RX, DIRECTION) \
  ag_tb_det_check #( \
    .Dir(DIRECTION) \
  ) NAME ( \
    .clk_i     (clk), \
    .tx_rst_ni (rst_n[TX]), \
    .rx_rst_ni (rst_n[RX]), \
    .psel_i    (g_die[TX].psel), \
    .penable_i (g_die[TX].penable), \
    .pwrite_i  (g_die[TX].pwrite), \
    .pready_i  (g_die[TX].pready), \
    .paddr_i   (g_die[TX].paddr), \
    .pwdata_i  (g_die[TX].pwdata), \
    .pstrb_i   (g_die[TX].pstrb), \
    .prdata_i  (g_die[TX].prdata), \
    .s_tvalid_i(g_die[TX].s_tvalid), \
    .s_tready_i(g_die[TX].s_tready), \
    .s_tdata_i (g_die[TX].s_tdata), \
    .s_tkeep_i (g_die[TX].s_tkeep), \
    .s_tlast_i (g_die[TX].s_tlast), \
    .s_tid_i   (g_die[TX].s_tid), \
    .s_tdest_i (g_die[TX].s_tdest), \
    .tx_time_i (g_die[TX].time_now), \
    .m_tvalid_i(g_die[RX].m_tvalid), \
    .m_tready_i(g_die[RX].m_tready), \
    .m_tdata_i (g_die[RX].m_tdata), \
    .m_tkeep_i (g_die[RX].m_tkeep), \
    .m_tlast_i (g_die[RX].m_tlast), \
    .m_tid_i   (g_die[RX].m_tid), \
    .m_tdest_i (g_die[RX].m_tdest), \
    .rx_time_i (g_die[RX].time_now) \
  );

  `AG_DET_CHECK(u_det_ab, 0, 1, 0)
  `AG_DET_CHECK(u_det_ba, 1, 0, 1)
  `undef AG_DET_CHECK

  // TIME CHECKER
  ag_tb_time u_time (
    .clk_i   (clk),
    .check_i (check_ports),
    .rst_ni  ({rst_n[DieB], rst_n[DieA]}),
    .time_i  ({g_die[1].time_now, g_die[0].time_now}),
    .tready_i({g_die[1].s_tready, g_die[0].s_tready})
  );

  // TEST CONTROL
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_limit;

`ifdef AG_TB_NETLIST_A
  `define AG_TB_TOP_B g_die[DieB].g_rtl.u_top
`else
  `define AG_TB_TOP_B g_die[DieB].u_top
`endif

  `include "ag_tb_tests.svh"

  ag_tb_tests tests;

  initial begin
    // power-on reset
    for (int d = 0; d < NumDies; d++) begin
      rst_n[d] = 1'b1;
      reset_release[d] = 0;
      irq_allowed[d] = 0;
      axi_ready_check[d] = 0;
    end
    #0.5;
    for (int d = 0; d < NumDies; d++) rst_n[d] = 1'b0;

    // A synchronized reset net that starts low from random state never falls, so its flops reset only at
    // the first clock edge. The port checks start after that edge.
    @(posedge clk);
    @(negedge clk);
    check_ports = 1;
    u_phy.sb_active = 1;
    model = new();
    axi_model = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "link_x16";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 400000;
    verbose = $test$plusargs("verbose");
    keep_going = $test$plusargs("keep_going");
    tests = new();
    fork
      tests.run_test(test_name);
      watchdog();
    join_any
    finish_test();
  end

endmodule
