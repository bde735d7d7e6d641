// AXI4 manager port: the far die's requests issued to local memory, responses sent back.
module ag_axi_mgr
  import ag_pkg::*;
#(
    parameter int unsigned AddrDepth  = 4,
    parameter int unsigned WDepth     = 6,
    parameter int unsigned RespDepth  = 4,
    parameter int unsigned OwedBursts = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cold_start_i,

    // AXI4 MANAGER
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

    // CLASS QUEUES
    output logic aw_class_ready_o,
    input  logic aw_valid_i,
    input  msg_t aw_msg_i,
    output logic w_class_ready_o,
    input  logic w_valid_i,
    input  msg_t w_msg_i,
    output logic ar_class_ready_o,
    input  logic ar_valid_i,
    input  msg_t ar_msg_i,
    output logic r_valid_o,
    output msg_t r_msg_o,
    input  logic r_ready_i,
    output logic b_valid_o,
    output msg_t b_msg_o,
    input  logic b_ready_i,

    // EVENTS
    output logic       wfill_o,     // W beat presented with zero strobes
    output logic [3:0] resp_drop_o  // R beats and B dropped this cycle
);

  `include "ag_assert.svh"

  localparam int unsigned AddrCountW = $clog2(AddrDepth + 1);
  localparam int unsigned WCountW = $clog2(WDepth + 1);
  localparam int unsigned RespCountW = $clog2(RespDepth + 1);
  localparam int unsigned OwedCountW = $clog2(OwedBursts + 1);
  localparam int unsigned SettleW = $clog2(RxBufRdLat + 1);
  localparam int unsigned RxRoom = RxBufRdLat + 1;
  localparam int unsigned DueW = 8;

  function automatic axi_addr_entry_t addr_entry(input msg_t raw);
    // verilator lint_off UNUSEDSIGNAL
    axi_addr_msg_t msg;  // head, reserved bits and padding
    // verilator lint_on UNUSEDSIGNAL
    msg = axi_addr_msg_t'(raw);
    return
    '{
        region: msg.region,
        qos: msg.qos,
        prot: msg.prot,
        cache: msg.cache,
        lock: msg.lock,
        burst: msg.burst,
        size: msg.size,
        len: msg.len,
        addr: msg.addr,
        id: msg.id
    }
    ;
  endfunction

  // COLD LINK-UP
  // Requests picked from the receive buffer before a cold link-up arrive up to RxBufRdLat
  // cycles after it and are dropped with the flushed queues.
  logic [SettleW-1:0] settle_q;
  logic               drop_in;
  logic               drain_q;
  logic               drain_d;
  logic               fill_q;

  assign drop_in = cold_start_i || settle_q != '0;

  // INPUT QUEUES
  axi_addr_entry_t                  aw_head;
  axi_addr_entry_t                  ar_head;
  axi_w_entry_t                     w_head;
  // verilator lint_off UNUSEDSIGNAL
  axi_w_msg_t                       w_in;  // reserved bits
  // verilator lint_on UNUSEDSIGNAL
  logic                             aw_fifo_valid;
  logic                             ar_fifo_valid;
  logic                             w_fifo_valid;
  logic            [AddrCountW-1:0] aw_count_next;
  logic            [AddrCountW-1:0] ar_count_next;
  logic            [   WCountW-1:0] w_count_next;
  logic                             aw_load;
  logic                             ar_load;
  logic                             w_load_norm;
  logic                             w_load_fill;

  // verilator lint_off UNUSEDSIGNAL
  logic            [AddrCountW-1:0] aw_count;
  logic            [AddrCountW-1:0] ar_count;
  logic            [   WCountW-1:0] w_count;
  // verilator lint_on UNUSEDSIGNAL

  axi_w_entry_t                     w_in_entry;
  axi_r_entry_t                     r_in_entry;
  axi_b_entry_t                     b_in_entry;

  assign w_in = axi_w_msg_t'(w_msg_i);
  assign w_in_entry = '{data: w_in.data, strb: w_in.strb, last: w_in.last};
  assign r_in_entry = '{
          data: m_axi_rdata_i,
          last: m_axi_rlast_i,
          resp: m_axi_rresp_i,
          id: m_axi_rid_i
      };
  assign b_in_entry = '{resp: m_axi_bresp_i, id: m_axi_bid_i};

  ag_msg_fifo #(
      .Width($bits(axi_addr_entry_t)),
      .Depth(AddrDepth)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (aw_valid_i && !drop_in),
      .push_data_i (addr_entry(aw_msg_i)),
      .pop_i       (aw_load),
      .valid_o     (aw_fifo_valid),
      .head_o      (aw_head),
      .count_o     (aw_count),
      .count_next_o(aw_count_next)
  );

  ag_msg_fifo #(
      .Width($bits(axi_addr_entry_t)),
      .Depth(AddrDepth)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (ar_valid_i && !drop_in),
      .push_data_i (addr_entry(ar_msg_i)),
      .pop_i       (ar_load),
      .valid_o     (ar_fifo_valid),
      .head_o      (ar_head),
      .count_o     (ar_count),
      .count_next_o(ar_count_next)
  );

  ag_msg_fifo #(
      .Width($bits(axi_w_entry_t)),
      .Depth(WDepth)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (w_valid_i && !drop_in),
      .push_data_i (w_in_entry),
      .pop_i       (w_load_norm),
      .valid_o     (w_fifo_valid),
      .head_o      (w_head),
      .count_o     (w_count),
      .count_next_o(w_count_next)
  );

  logic aw_class_ready_q;
  logic ar_class_ready_q;
  logic w_class_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_class_ready_q <= 1'b0;
      ar_class_ready_q <= 1'b0;
      w_class_ready_q  <= 1'b0;
      settle_q         <= '0;
    end else begin
      aw_class_ready_q <= AddrCountW'(AddrDepth) - aw_count_next >= AddrCountW'(RxRoom);
      ar_class_ready_q <= AddrCountW'(AddrDepth) - ar_count_next >= AddrCountW'(RxRoom);
      w_class_ready_q  <= WCountW'(WDepth) - w_count_next >= WCountW'(RxRoom);
      if (cold_start_i) begin
        settle_q <= SettleW'(RxBufRdLat);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign aw_class_ready_o = aw_class_ready_q;
  assign ar_class_ready_o = ar_class_ready_q;
  assign w_class_ready_o  = w_class_ready_q;

  // AW AND AR OUTPUT
  // An AW and the AR stay presented through a cold link-up, since valid may not fall
  // before its transfer.
  axi_addr_entry_t                  aw_out_q;
  axi_addr_entry_t                  ar_out_q;
  logic                             aw_out_valid_q;
  logic                             ar_out_valid_q;
  logic                             owed_valid;
  logic            [OwedCountW-1:0] owed_count;
  logic            [           7:0] owed_len;

  // verilator lint_off UNUSEDSIGNAL
  logic            [OwedCountW-1:0] owed_count_next;
  // verilator lint_on UNUSEDSIGNAL

  assign aw_load = (!aw_out_valid_q || m_axi_awready_i) && aw_fifo_valid && !drain_q
                   && !cold_start_i && owed_count < OwedCountW'(OwedBursts);
  assign ar_load = (!ar_out_valid_q || m_axi_arready_i) && ar_fifo_valid && !drain_q
                   && !cold_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_out_q       <= '0;
      aw_out_valid_q <= 1'b0;
      ar_out_q       <= '0;
      ar_out_valid_q <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_out_q       <= aw_head;
        aw_out_valid_q <= 1'b1;
      end else if (m_axi_awready_i) begin
        aw_out_valid_q <= 1'b0;
      end
      if (ar_load) begin
        ar_out_q       <= ar_head;
        ar_out_valid_q <= 1'b1;
      end else if (m_axi_arready_i) begin
        ar_out_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid_o  = aw_out_valid_q;
  assign m_axi_awid_o     = aw_out_q.id;
  assign m_axi_awaddr_o   = aw_out_q.addr;
  assign m_axi_awlen_o    = aw_out_q.len;
  assign m_axi_awsize_o   = aw_out_q.size;
  assign m_axi_awburst_o  = aw_out_q.burst;
  assign m_axi_awlock_o   = aw_out_q.lock;
  assign m_axi_awcache_o  = aw_out_q.cache;
  assign m_axi_awprot_o   = aw_out_q.prot;
  assign m_axi_awqos_o    = aw_out_q.qos;
  assign m_axi_awregion_o = aw_out_q.region;
  assign m_axi_arvalid_o  = ar_out_valid_q;
  assign m_axi_arid_o     = ar_out_q.id;
  assign m_axi_araddr_o   = ar_out_q.addr;
  assign m_axi_arlen_o    = ar_out_q.len;
  assign m_axi_arsize_o   = ar_out_q.size;
  assign m_axi_arburst_o  = ar_out_q.burst;
  assign m_axi_arlock_o   = ar_out_q.lock;
  assign m_axi_arcache_o  = ar_out_q.cache;
  assign m_axi_arprot_o   = ar_out_q.prot;
  assign m_axi_arqos_o    = ar_out_q.qos;
  assign m_axi_arregion_o = ar_out_q.region;

  // BURSTS OWED W BEATS
  // A burst enters when its AW is loaded for presentation, so its first W beat can show no
  // earlier than the cycle after AWVALID rises.
  logic         [7:0] w_beat_q;
  logic               w_last_beat;
  axi_w_entry_t       w_out_q;
  logic               w_out_valid_q;
  logic               w_out_free;

  assign w_out_free  = !w_out_valid_q || m_axi_wready_i;
  assign w_last_beat = w_beat_q == owed_len;
  assign w_load_norm = w_out_free && owed_valid && !fill_q && !cold_start_i && w_fifo_valid;
  assign w_load_fill = w_out_free && owed_valid && fill_q;

  ag_msg_fifo #(
      .Width(8),
      .Depth(OwedBursts)
  ) u_owed_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (aw_load),
      .push_data_i (aw_head.len),
      .pop_i       ((w_load_norm || w_load_fill) && w_last_beat),
      .valid_o     (owed_valid),
      .head_o      (owed_len),
      .count_o     (owed_count),
      .count_next_o(owed_count_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q      <= '0;
      w_out_q       <= '0;
      w_out_valid_q <= 1'b0;
      fill_q        <= 1'b0;
    end else begin
      fill_q <= cold_start_i || (fill_q && owed_count_next != '0);
      if (w_load_norm || w_load_fill) begin
        w_beat_q <= w_last_beat ? '0 : w_beat_q + 1'b1;
      end
      if (w_load_fill) begin
        w_out_q       <= '{data: '0, strb: '0, last: w_last_beat};
        w_out_valid_q <= 1'b1;
      end else if (w_load_norm) begin
        w_out_q       <= w_head;
        w_out_valid_q <= 1'b1;
      end else if (m_axi_wready_i) begin
        w_out_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_wvalid_o = w_out_valid_q;
  assign m_axi_wdata_o  = w_out_q.data;
  assign m_axi_wstrb_o  = w_out_q.strb;
  assign m_axi_wlast_o  = w_out_q.last;

  logic wfill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wfill_q <= 1'b0;
    end else begin
      wfill_q <= w_load_fill;
    end
  end

  assign wfill_o = wfill_q;

  // RESPONSES STILL DUE FROM MEMORY
  logic [DueW-1:0] rd_due_q;
  logic [DueW-1:0] wr_due_q;
  logic            r_fire;
  logic            b_fire;
  logic            ar_fire;
  logic            aw_fire;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;

  assign drain_d = cold_start_i
                   || (drain_q && !(rd_due_q == '0 && wr_due_q == '0 && !aw_out_valid_q
                                    && !ar_out_valid_q && !w_out_valid_q && !owed_valid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_due_q <= '0;
      wr_due_q <= '0;
      drain_q  <= 1'b0;
    end else begin
      rd_due_q <= rd_due_q + DueW'(ar_fire) - DueW'(r_fire && m_axi_rlast_i);
      wr_due_q <= wr_due_q + DueW'(aw_fire) - DueW'(b_fire);
      drain_q  <= drain_d;
    end
  end

  // R AND B TO THE LINK
  axi_r_entry_t                  r_head;
  axi_b_entry_t                  b_head;
  axi_r_msg_t                    r_msg;
  axi_b_msg_t                    b_msg;
  logic                          r_ready_q;
  logic                          b_ready_q;
  logic         [RespCountW-1:0] r_count;
  logic         [RespCountW-1:0] b_count;
  logic         [RespCountW-1:0] r_count_next;
  logic         [RespCountW-1:0] b_count_next;
  logic                          r_drop;
  logic                          b_drop;

  assign r_fire = m_axi_rvalid_i && r_ready_q;
  assign b_fire = m_axi_bvalid_i && b_ready_q;
  assign r_drop = drain_q || cold_start_i;
  assign b_drop = drain_q || cold_start_i;

  ag_msg_fifo #(
      .Width($bits(axi_r_entry_t)),
      .Depth(RespDepth)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (r_fire && !r_drop),
      .push_data_i (r_in_entry),
      .pop_i       (r_valid_o && r_ready_i),
      .valid_o     (r_valid_o),
      .head_o      (r_head),
      .count_o     (r_count),
      .count_next_o(r_count_next)
  );

  ag_msg_fifo #(
      .Width($bits(axi_b_entry_t)),
      .Depth(RespDepth)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (b_fire && !b_drop),
      .push_data_i (b_in_entry),
      .pop_i       (b_valid_o && b_ready_i),
      .valid_o     (b_valid_o),
      .head_o      (b_head),
      .count_o     (b_count),
      .count_next_o(b_count_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      b_ready_q <= 1'b0;
    end else begin
      r_ready_q <= drain_d || r_count_next < RespCountW'(RespDepth);
      b_ready_q <= drain_d || b_count_next < RespCountW'(RespDepth);
    end
  end

  assign m_axi_rready_o = r_ready_q;
  assign m_axi_bready_o = b_ready_q;

  always_comb begin
    r_msg          = '0;
    r_msg.head.cls = CLS_R;
    r_msg.head.len = LenData;
    r_msg.id       = r_head.id;
    r_msg.resp     = r_head.resp;
    r_msg.last     = r_head.last;
    r_msg.data     = r_head.data;

    b_msg          = '0;
    b_msg.head.cls = CLS_B;
    b_msg.head.len = LenResp;
    b_msg.id       = b_head.id;
    b_msg.resp     = b_head.resp;
  end

  assign r_msg_o = r_msg;
  assign b_msg_o = b_msg;

  always_comb begin
    resp_drop_o = 4'(r_fire && r_drop) + 4'(b_fire && b_drop);
    if (cold_start_i) begin
      resp_drop_o = resp_drop_o + 4'(r_count) + 4'(b_count);
    end
  end

  // ASSERTIONS
  `AG_ASSERT(AwHeld, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(aw_out_q))
  `AG_ASSERT(ArHeld, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(ar_out_q))
  `AG_ASSERT(WHeld, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(w_out_q))
  `AG_ASSERT(WAfterAw, w_load_norm || w_load_fill |-> owed_valid)
  `AG_ASSERT(WLastMatches, w_load_norm |-> w_head.last == w_last_beat)
  `AG_ASSERT(NoNewWhileDraining, aw_load || ar_load |-> !drain_q)
  `AG_ASSERT(DueNoWrap, !(rd_due_q == '1 && ar_fire) && !(wr_due_q == '1 && aw_fire))
  `AG_ASSERT(ReadWasDue, r_fire && m_axi_rlast_i |-> rd_due_q != '0)
  `AG_ASSERT(WriteWasDue, b_fire |-> wr_due_q != '0)
  `AG_ASSERT(ROfferHeld, r_valid_o && !r_ready_i && !cold_start_i |=> r_valid_o)
  `AG_ASSERT(BOfferHeld, b_valid_o && !b_ready_i && !cold_start_i |=> b_valid_o)
  `AG_ASSERT(NoTakeAtCold,
             !(cold_start_i && ((r_valid_o && r_ready_i) || (b_valid_o && b_ready_i))))
  `AG_ASSERT(AwClassRight, aw_valid_i |-> aw_msg_i[ClassW-1:0] == CLS_AW)
  `AG_ASSERT(ArClassRight, ar_valid_i |-> ar_msg_i[ClassW-1:0] == CLS_AR)
  `AG_ASSERT(WClassRight, w_valid_i |-> w_in.head.cls == CLS_W)
  `AG_ASSERT_KNOWN(ValidKnown, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o, m_axi_rready_o,
                                m_axi_bready_o})
  `AG_COVER(ColdWithAwHeld, cold_start_i && m_axi_awvalid_o && !m_axi_awready_i)
  `AG_COVER(ZeroStrobeBeat, w_load_fill)
  `AG_COVER(DrainDrop, (r_fire || b_fire) && drain_q)

endmodule
