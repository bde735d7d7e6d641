// Reset of the synthesized netlist from unknown state, with every control output checked for X and Z.
`timescale 1ns / 1ps
module ag_netlist_x_tb;

  localparam int NumLanes = 18;
  localparam int LaneW = 32;
  localparam int SbW = 64;
  localparam int CohPayloadW = 120;
  localparam int ResetCycles = 16;
  localparam int RegStatus = 12'h004;
  localparam int RegIntEnable = 12'h01C;

  int   check_cycles;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  bit   checking = 1'b0;

  always #1.5625 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // INPUTS AT REST
  // Every input is known. Response readies are high so that nothing the die offers is held back.
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;

  // OUTPUTS UNDER CHECK
  logic pready;
  logic pslverr;
  logic irq;
  logic [NumLanes*LaneW-1:0] lane_tx;
  logic sb_tx_valid;
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic s_tready;
  logic m_tvalid;
  logic [2:0] coh_tx_ready;
  logic [2:0] coh_rx_valid;

  ag_top u_top (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .paddr_i              (paddr),
      .pwdata_i             (pwdata),
      .pstrb_i              (4'hf),
      .pprot_i              (3'b000),
      .pready_o             (pready),
      .prdata_o             (),
      .pslverr_o            (pslverr),
      .irq_o                (irq),
      .lane_tx_o            (lane_tx),
      .lane_rx_i            ('0),
      .sb_tx_valid_o        (sb_tx_valid),
      .sb_tx_ready_i        (1'b1),
      .sb_tx_data_o         (),
      .sb_rx_valid_i        (1'b0),
      .sb_rx_data_i         ('0),
      .s_axi_awvalid_i      (1'b0),
      .s_axi_awready_o      (s_awready),
      .s_axi_awid_i         ('0),
      .s_axi_awaddr_i       ('0),
      .s_axi_awlen_i        ('0),
      .s_axi_awsize_i       ('0),
      .s_axi_awburst_i      ('0),
      .s_axi_awlock_i       (1'b0),
      .s_axi_awcache_i      ('0),
      .s_axi_awprot_i       ('0),
      .s_axi_awqos_i        ('0),
      .s_axi_awregion_i     ('0),
      .s_axi_wvalid_i       (1'b0),
      .s_axi_wready_o       (s_wready),
      .s_axi_wdata_i        ('0),
      .s_axi_wstrb_i        ('0),
      .s_axi_wlast_i        (1'b0),
      .s_axi_bvalid_o       (s_bvalid),
      .s_axi_bready_i       (1'b1),
      .s_axi_bid_o          (),
      .s_axi_bresp_o        (),
      .s_axi_arvalid_i      (1'b0),
      .s_axi_arready_o      (s_arready),
      .s_axi_arid_i         ('0),
      .s_axi_araddr_i       ('0),
      .s_axi_arlen_i        ('0),
      .s_axi_arsize_i       ('0),
      .s_axi_arburst_i      ('0),
      .s_axi_arlock_i       (1'b0),
      .s_axi_arcache_i      ('0),
      .s_axi_arprot_i       ('0),
      .s_axi_arqos_i        ('0),
      .s_axi_arregion_i     ('0),
      .s_axi_rvalid_o       (s_rvalid),
      .s_axi_rready_i       (1'b1),
      .s_axi_rid_o          (),
      .s_axi_rdata_o        (),
      .s_axi_rresp_o        (),
      .s_axi_rlast_o        (),
      .m_axi_awvalid_o      (m_awvalid),
      .m_axi_awready_i      (1'b0),
      .m_axi_awid_o         (),
      .m_axi_awaddr_o       (),
      .m_axi_awlen_o        (),
      .m_axi_awsize_o       (),
      .m_axi_awburst_o      (),
      .m_axi_awlock_o       (),
      .m_axi_awcache_o      (),
      .m_axi_awprot_o       (),
      .m_axi_awqos_o        (),
      .m_axi_awregion_o     (),
      .m_axi_wvalid_o       (m_wvalid),
      .m_axi_wready_i       (1'b0),
      .m_axi_wdata_o        (),
      .m_axi_wstrb_o        (),
      .m_axi_wlast_o        (),
      .m_axi_bvalid_i       (1'b0),
      .m_axi_bready_o       (m_bready),
      .m_axi_bid_i          ('0),
      .m_axi_bresp_i        ('0),
      .m_axi_arvalid_o      (m_arvalid),
      .m_axi_arready_i      (1'b0),
      .m_axi_arid_o         (),
      .m_axi_araddr_o       (),
      .m_axi_arlen_o        (),
      .m_axi_arsize_o       (),
      .m_axi_arburst_o      (),
      .m_axi_arlock_o       (),
      .m_axi_arcache_o      (),
      .m_axi_arprot_o       (),
      .m_axi_arqos_o        (),
      .m_axi_arregion_o     (),
      .m_axi_rvalid_i       (1'b0),
      .m_axi_rready_o       (m_rready),
      .m_axi_rid_i          ('0),
      .m_axi_rdata_i        ('0),
      .m_axi_rresp_i        ('0),
      .m_axi_rlast_i        (1'b0),
      .s_axis_tvalid_i      (1'b0),
      .s_axis_tready_o      (s_tready),
      .s_axis_tdata_i       ('0),
      .s_axis_tkeep_i       ('0),
      .s_axis_tlast_i       (1'b0),
      .s_axis_tid_i         ('0),
      .s_axis_tdest_i       ('0),
      .m_axis_tvalid_o      (m_tvalid),
      .m_axis_tready_i      (1'b1),
      .m_axis_tdata_o       (),
      .m_axis_tkeep_o       (),
      .m_axis_tlast_o       (),
      .m_axis_tid_o         (),
      .m_axis_tdest_o       (),
      .coh_req_tx_valid_i   (1'b0),
      .coh_req_tx_ready_o   (coh_tx_ready[0]),
      .coh_req_tx_payload_i ('0),
      .coh_req_tx_has_data_i(1'b0),
      .coh_req_tx_data_i    ('0),
      .coh_req_rx_valid_o   (coh_rx_valid[0]),
      .coh_req_rx_ready_i   (1'b1),
      .coh_req_rx_payload_o (),
      .coh_req_rx_has_data_o(),
      .coh_req_rx_data_o    (),
      .coh_snp_tx_valid_i   (1'b0),
      .coh_snp_tx_ready_o   (coh_tx_ready[1]),
      .coh_snp_tx_payload_i ('0),
      .coh_snp_tx_has_data_i(1'b0),
      .coh_snp_tx_data_i    ('0),
      .coh_snp_rx_valid_o   (coh_rx_valid[1]),
      .coh_snp_rx_ready_i   (1'b1),
      .coh_snp_rx_payload_o (),
      .coh_snp_rx_has_data_o(),
      .coh_snp_rx_data_o    (),
      .coh_rsp_tx_valid_i   (1'b0),
      .coh_rsp_tx_ready_o   (coh_tx_ready[2]),
      .coh_rsp_tx_payload_i ('0),
      .coh_rsp_tx_has_data_i(1'b0),
      .coh_rsp_tx_data_i    ('0),
      .coh_rsp_rx_valid_o   (coh_rx_valid[2]),
      .coh_rsp_rx_ready_i   (1'b1),
      .coh_rsp_rx_payload_o (),
      .coh_rsp_rx_has_data_o(),
      .coh_rsp_rx_data_o    (),
      .time_o               ()
  );

  // X AND Z CHECK
  // Outputs are sampled on the falling edge, half a cycle after the flops that drive them.
  int errors = 0;
  int checked = 0;

  task automatic check_group(input string name, input logic [NumLanes*LaneW-1:0] bits);
    if ($isunknown(bits)) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s unknown (%b)", cycle, name, bits);
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      checked++;
      check_group("pready_o", pready);
      check_group("pslverr_o", pslverr);
      check_group("irq_o", irq);
      check_group("sb_tx_valid_o", sb_tx_valid);
      check_group("lane_tx_o", lane_tx);
      check_group("s_axi_awready_o", s_awready);
      check_group("s_axi_wready_o", s_wready);
      check_group("s_axi_bvalid_o", s_bvalid);
      check_group("s_axi_arready_o", s_arready);
      check_group("s_axi_rvalid_o", s_rvalid);
      check_group("m_axi_awvalid_o", m_awvalid);
      check_group("m_axi_wvalid_o", m_wvalid);
      check_group("m_axi_bready_o", m_bready);
      check_group("m_axi_arvalid_o", m_arvalid);
      check_group("m_axi_rready_o", m_rready);
      check_group("s_axis_tready_o", s_tready);
      check_group("m_axis_tvalid_o", m_tvalid);
      check_group("coh_*_tx_ready_o", coh_tx_ready);
      check_group("coh_*_rx_valid_o", coh_rx_valid);
    end
  end

  // APB ACCESS
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data);
    @(posedge clk);
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // A die that never answers an APB access stops the run here.
  always @(posedge clk) begin
    if (cycle > ResetCycles + check_cycles + 1000) begin
      $display("FAIL netlist_x stopped at cycle %0d after %0d checked cycles", cycle, checked);
      $finish;
    end
  end

  // SEQUENCE
  // The die starts training from reset and, with no peer, keeps retrying, so the sideband and lane outputs
  // move through the check.
  initial begin
    if (!$value$plusargs("cycles=%d", check_cycles)) check_cycles = 2000;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    checking = 1'b1;
    repeat (8) @(posedge clk);
    apb(1'b0, RegStatus, '0);
    apb(1'b1, RegIntEnable, 32'h0000_ffff);
    apb(1'b0, RegIntEnable, '0);
    while (checked < check_cycles) @(posedge clk);
    checking = 1'b0;
    if (errors == 0)
      $display("PASS netlist_x cycles=%0d after reset, every control output known", checked);
    else $display("FAIL netlist_x %0d unknown outputs in %0d cycles after reset", errors, checked);
    $finish;
  end

endmodule
