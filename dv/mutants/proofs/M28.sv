// ag_axi_sub with and without fault M28, driven alike from reset, and the receive buffer that reads the R flag.
// depth 1
module mutant_proof
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         link_up_i,
    input logic         cold_start_i,
    input logic         dead_i,
    input logic         enable_i,
    input logic         s_axi_awvalid_i,
    input logic [  7:0] s_axi_awid_i,
    input logic [ 63:0] s_axi_awaddr_i,
    input logic [  7:0] s_axi_awlen_i,
    input logic [  2:0] s_axi_awsize_i,
    input logic [  1:0] s_axi_awburst_i,
    input logic         s_axi_awlock_i,
    input logic [  3:0] s_axi_awcache_i,
    input logic [  2:0] s_axi_awprot_i,
    input logic [  3:0] s_axi_awqos_i,
    input logic [  3:0] s_axi_awregion_i,
    input logic         s_axi_wvalid_i,
    input logic [511:0] s_axi_wdata_i,
    input logic [ 63:0] s_axi_wstrb_i,
    input logic         s_axi_wlast_i,
    input logic         s_axi_bready_i,
    input logic         s_axi_arvalid_i,
    input logic [  7:0] s_axi_arid_i,
    input logic [ 63:0] s_axi_araddr_i,
    input logic [  7:0] s_axi_arlen_i,
    input logic [  2:0] s_axi_arsize_i,
    input logic [  1:0] s_axi_arburst_i,
    input logic         s_axi_arlock_i,
    input logic [  3:0] s_axi_arcache_i,
    input logic [  2:0] s_axi_arprot_i,
    input logic [  3:0] s_axi_arqos_i,
    input logic [  3:0] s_axi_arregion_i,
    input logic         s_axi_rready_i,
    input logic         aw_ready_i,
    input logic         w_ready_i,
    input logic         ar_ready_i,
    input logic         r_valid_i,
    input msg_t         r_msg_i,
    input logic         b_valid_i,
    input msg_t         b_msg_i
);

  // OUTPUTS BUT THE R FLAG, GOLD THEN FAULTY
  typedef struct packed {
    logic         s_axi_awready;
    logic         s_axi_wready;
    logic         s_axi_bvalid;
    logic [7:0]   s_axi_bid;
    logic [1:0]   s_axi_bresp;
    logic         s_axi_arready;
    logic         s_axi_rvalid;
    logic [7:0]   s_axi_rid;
    logic [511:0] s_axi_rdata;
    logic [1:0]   s_axi_rresp;
    logic         s_axi_rlast;
    logic         aw_valid;
    msg_t         aw_msg;
    logic         w_valid;
    msg_t         w_msg;
    logic         ar_valid;
    msg_t         ar_msg;
    logic         b_class_ready;
    logic         down;
    logic [1:0]   slverr;
  } outputs_t;

  outputs_t gold_out, fault_out;
  logic gold_ready;
  logic fault_ready;

  ag_axi_sub gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .cold_start_i    (cold_start_i),
      .dead_i          (dead_i),
      .enable_i        (enable_i),
      .s_axi_awvalid_i (s_axi_awvalid_i),
      .s_axi_awready_o (gold_out.s_axi_awready),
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
      .s_axi_wready_o  (gold_out.s_axi_wready),
      .s_axi_wdata_i   (s_axi_wdata_i),
      .s_axi_wstrb_i   (s_axi_wstrb_i),
      .s_axi_wlast_i   (s_axi_wlast_i),
      .s_axi_bvalid_o  (gold_out.s_axi_bvalid),
      .s_axi_bready_i  (s_axi_bready_i),
      .s_axi_bid_o     (gold_out.s_axi_bid),
      .s_axi_bresp_o   (gold_out.s_axi_bresp),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (gold_out.s_axi_arready),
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
      .s_axi_rvalid_o  (gold_out.s_axi_rvalid),
      .s_axi_rready_i  (s_axi_rready_i),
      .s_axi_rid_o     (gold_out.s_axi_rid),
      .s_axi_rdata_o   (gold_out.s_axi_rdata),
      .s_axi_rresp_o   (gold_out.s_axi_rresp),
      .s_axi_rlast_o   (gold_out.s_axi_rlast),
      .aw_valid_o      (gold_out.aw_valid),
      .aw_msg_o        (gold_out.aw_msg),
      .aw_ready_i      (aw_ready_i),
      .w_valid_o       (gold_out.w_valid),
      .w_msg_o         (gold_out.w_msg),
      .w_ready_i       (w_ready_i),
      .ar_valid_o      (gold_out.ar_valid),
      .ar_msg_o        (gold_out.ar_msg),
      .ar_ready_i      (ar_ready_i),
      .r_class_ready_o (gold_ready),
      .r_valid_i       (r_valid_i),
      .r_msg_i         (r_msg_i),
      .b_class_ready_o (gold_out.b_class_ready),
      .b_valid_i       (b_valid_i),
      .b_msg_i         (b_msg_i),
      .down_o          (gold_out.down),
      .slverr_o        (gold_out.slverr)
  );

  gt_axi_sub fault (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .cold_start_i    (cold_start_i),
      .dead_i          (dead_i),
      .enable_i        (enable_i),
      .s_axi_awvalid_i (s_axi_awvalid_i),
      .s_axi_awready_o (fault_out.s_axi_awready),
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
      .s_axi_wready_o  (fault_out.s_axi_wready),
      .s_axi_wdata_i   (s_axi_wdata_i),
      .s_axi_wstrb_i   (s_axi_wstrb_i),
      .s_axi_wlast_i   (s_axi_wlast_i),
      .s_axi_bvalid_o  (fault_out.s_axi_bvalid),
      .s_axi_bready_i  (s_axi_bready_i),
      .s_axi_bid_o     (fault_out.s_axi_bid),
      .s_axi_bresp_o   (fault_out.s_axi_bresp),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (fault_out.s_axi_arready),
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
      .s_axi_rvalid_o  (fault_out.s_axi_rvalid),
      .s_axi_rready_i  (s_axi_rready_i),
      .s_axi_rid_o     (fault_out.s_axi_rid),
      .s_axi_rdata_o   (fault_out.s_axi_rdata),
      .s_axi_rresp_o   (fault_out.s_axi_rresp),
      .s_axi_rlast_o   (fault_out.s_axi_rlast),
      .aw_valid_o      (fault_out.aw_valid),
      .aw_msg_o        (fault_out.aw_msg),
      .aw_ready_i      (aw_ready_i),
      .w_valid_o       (fault_out.w_valid),
      .w_msg_o         (fault_out.w_msg),
      .w_ready_i       (w_ready_i),
      .ar_valid_o      (fault_out.ar_valid),
      .ar_msg_o        (fault_out.ar_msg),
      .ar_ready_i      (ar_ready_i),
      .r_class_ready_o (fault_ready),
      .r_valid_i       (r_valid_i),
      .r_msg_i         (r_msg_i),
      .b_class_ready_o (fault_out.b_class_ready),
      .b_valid_i       (b_valid_i),
      .b_msg_i         (b_msg_i),
      .down_o          (fault_out.down),
      .slverr_o        (fault_out.slverr)
  );

  // the flag reaches ag_rxbuf through wires only, on the same reset
  logic [NumClasses-1:0] class_ready;

  always_comb begin
    class_ready        = '1;
    class_ready[CLS_R] = gold_ready;
  end

  ag_rxbuf rxbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_class_ready_i(class_ready)
  );

  // START IN RESET
  logic first_q = 1'b1;
  logic reset_last_q;

  always_ff @(posedge clk_i) begin
    first_q      <= 1'b0;
    reset_last_q <= !rst_ni;
  end

  // The FIFO storage has no reset and powers up alike in both copies.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (gold.u_aw_fifo.mem_q == fault.u_aw_fifo.mem_q);
      assume (gold.u_ar_fifo.mem_q == fault.u_ar_fifo.mem_q);
      assume (gold.u_w_fifo.mem_q == fault.u_w_fifo.mem_q);
      assume (gold.u_owed_fifo.mem_q == fault.u_owed_fifo.mem_q);
      assume (gold.u_r_fifo.mem_q == fault.u_r_fifo.mem_q);
      assume (gold.u_b_fifo.mem_q == fault.u_b_fifo.mem_q);
    end
  end

  // CHECKS
  // Every other output agrees in every cycle. The flags agree outside reset and its first cycle, and where
  // they differ the buffer holds no R message, so its read choice cannot depend on the flag.
  always_comb begin
    assert (gold_out == fault_out);
    assert (gold.r_count_next == fault.r_count_next);
    if (!first_q && rst_ni && !reset_last_q) assert (gold_ready == fault_ready);
    if (gold_ready != fault_ready) assert (rxbuf.heads_q[CLS_R] == '0);
  end

  // INDUCTION LEMMAS
  // Every register but the fault's own flag holds the same value in both copies.
  `define AG_SAME(path) assert (gold.path == fault.path);

  always_comb begin
    `AG_SAME(aw_ready_q)
    `AG_SAME(ar_ready_q)
    `AG_SAME(w_ready_q)
    `AG_SAME(w_beat_q)
    `AG_SAME(wr_abort_q)
    `AG_SAME(rd_abort_q)
    `AG_SAME(down_q)
    `AG_SAME(settle_q)
    `AG_SAME(r_out_q)
    `AG_SAME(r_out_valid_q)
    `AG_SAME(b_out_q)
    `AG_SAME(b_out_valid_q)
    `AG_SAME(b_class_ready_q)
    `AG_SAME(slverr_q)
    `AG_SAME(u_rd_track.valid_q)
    `AG_SAME(u_rd_track.id_q)
    `AG_SAME(u_rd_track.len_q)
    `AG_SAME(u_rd_track.done_q)
    `AG_SAME(u_rd_track.id_head_q)
    `AG_SAME(u_rd_track.id_tail_q)
    `AG_SAME(u_rd_track.id_next_q)
    `AG_SAME(u_rd_track.age_next_q)
    `AG_SAME(u_rd_track.age_prev_q)
    `AG_SAME(u_rd_track.age_head_q)
    `AG_SAME(u_rd_track.age_tail_q)
    `AG_SAME(u_rd_track.count_q)
    `AG_SAME(u_wr_track.valid_q)
    `AG_SAME(u_wr_track.id_q)
    `AG_SAME(u_wr_track.len_q)
    `AG_SAME(u_wr_track.done_q)
    `AG_SAME(u_wr_track.id_head_q)
    `AG_SAME(u_wr_track.id_tail_q)
    `AG_SAME(u_wr_track.id_next_q)
    `AG_SAME(u_wr_track.age_next_q)
    `AG_SAME(u_wr_track.age_prev_q)
    `AG_SAME(u_wr_track.age_head_q)
    `AG_SAME(u_wr_track.age_tail_q)
    `AG_SAME(u_wr_track.count_q)
    `AG_SAME(u_aw_fifo.wr_ptr_q)
    `AG_SAME(u_aw_fifo.rd_ptr_q)
    `AG_SAME(u_aw_fifo.count_q)
    `AG_SAME(u_aw_fifo.mem_q)
    `AG_SAME(u_ar_fifo.wr_ptr_q)
    `AG_SAME(u_ar_fifo.rd_ptr_q)
    `AG_SAME(u_ar_fifo.count_q)
    `AG_SAME(u_ar_fifo.mem_q)
    `AG_SAME(u_w_fifo.wr_ptr_q)
    `AG_SAME(u_w_fifo.rd_ptr_q)
    `AG_SAME(u_w_fifo.count_q)
    `AG_SAME(u_w_fifo.mem_q)
    `AG_SAME(u_owed_fifo.wr_ptr_q)
    `AG_SAME(u_owed_fifo.rd_ptr_q)
    `AG_SAME(u_owed_fifo.count_q)
    `AG_SAME(u_owed_fifo.mem_q)
    `AG_SAME(u_r_fifo.wr_ptr_q)
    `AG_SAME(u_r_fifo.rd_ptr_q)
    `AG_SAME(u_r_fifo.count_q)
    `AG_SAME(u_r_fifo.mem_q)
    `AG_SAME(u_b_fifo.wr_ptr_q)
    `AG_SAME(u_b_fifo.rd_ptr_q)
    `AG_SAME(u_b_fifo.count_q)
    `AG_SAME(u_b_fifo.mem_q)
  end

  `undef AG_SAME
endmodule
