// AXI4 subordinate port: local requests to the far die, responses back, SLVERR after a cold link-up.
module ag_axi_sub
  import ag_pkg::*;
#(
    parameter int unsigned Outstanding = 32,
    parameter int unsigned AddrDepth   = 2,
    parameter int unsigned WDepth      = 4,
    parameter int unsigned RespDepth   = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic cold_start_i,
    input logic dead_i,        // link down and certain to come back cold
    input logic enable_i,

    // AXI4 SUBORDINATE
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

    // CLASS QUEUES
    output logic aw_valid_o,
    output msg_t aw_msg_o,
    input  logic aw_ready_i,
    output logic w_valid_o,
    output msg_t w_msg_o,
    input  logic w_ready_i,
    output logic ar_valid_o,
    output msg_t ar_msg_o,
    input  logic ar_ready_i,
    output logic r_class_ready_o,
    input  logic r_valid_i,
    input  msg_t r_msg_i,
    output logic b_class_ready_o,
    input  logic b_valid_i,
    input  msg_t b_msg_i,

    // STATUS AND EVENTS
    output logic       down_o,   // link down for good
    output logic [1:0] slverr_o  // transactions completed with SLVERR this cycle
);

  `include "ag_assert.svh"

  localparam int unsigned IdxW = $clog2(Outstanding);
  localparam int unsigned AddrCountW = $clog2(AddrDepth + 1);
  localparam int unsigned WCountW = $clog2(WDepth + 1);
  localparam int unsigned RespCountW = $clog2(RespDepth + 1);
  localparam int unsigned OwedCountW = $clog2(Outstanding + 1);
  localparam int unsigned SettleW = $clog2(RxBufRdLat + 1);
  localparam int unsigned RxRoom = RxBufRdLat + 1;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct packed {
    logic [7:0]      len;
    logic [IdxW-1:0] idx;
  } owed_entry_t;

  function automatic msg_t addr_msg(input axi_addr_entry_t entry, input msg_class_e cls);
    axi_addr_msg_t msg;
    msg          = '0;
    msg.head.cls = cls;
    msg.head.len = LenAddr;
    msg.id       = entry.id;
    msg.addr     = entry.addr;
    msg.len      = entry.len;
    msg.size     = entry.size;
    msg.burst    = entry.burst;
    msg.lock     = entry.lock;
    msg.cache    = entry.cache;
    msg.prot     = entry.prot;
    msg.qos      = entry.qos;
    msg.region   = entry.region;
    return msg;
  endfunction

  // LINK DOWN FOR GOOD AND ABORT
  logic               down_q;
  logic               down_d;
  logic               abort_start;
  logic               rd_abort_q;
  logic               rd_abort_d;
  logic               wr_abort_q;
  logic               wr_abort_d;
  logic [SettleW-1:0] settle_q;
  logic               drop_r;
  logic               drop_b;
  logic               rd_empty;
  logic               wr_empty;

  assign abort_start = cold_start_i || (dead_i && !down_q);
  assign down_d      = !cold_start_i && (down_q || dead_i);
  assign rd_abort_d  = abort_start || (rd_abort_q && (down_q || !rd_empty));
  assign wr_abort_d  = abort_start || (wr_abort_q && (down_q || !wr_empty));

  // Responses picked from the receive buffer before a cold link-up arrive up to RxBufRdLat
  // cycles after it, so they are dropped for that long as well.
  assign drop_r      = abort_start || rd_abort_q || settle_q != '0;
  assign drop_b      = abort_start || wr_abort_q || settle_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q     <= 1'b0;
      rd_abort_q <= 1'b0;
      wr_abort_q <= 1'b0;
      settle_q   <= '0;
    end else begin
      down_q     <= down_d;
      rd_abort_q <= rd_abort_d;
      wr_abort_q <= wr_abort_d;
      if (abort_start) begin
        settle_q <= SettleW'(RxBufRdLat);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign down_o = down_q || dead_i;

  // TRACKERS
  logic            ar_fire;
  logic            aw_fire;
  logic [IdxW-1:0] wr_alloc_idx;
  logic            rd_room_next;
  logic            wr_room_next;
  logic            rd_resp;
  logic [     7:0] rd_resp_id;
  logic            rd_resp_last;
  logic            wr_resp;
  logic [     7:0] wr_resp_id;
  logic [     7:0] rd_head_id;
  logic [     7:0] rd_head_left;
  logic [IdxW-1:0] wr_head_idx;
  logic [     7:0] wr_head_id;

  // verilator lint_off UNUSEDSIGNAL
  logic [IdxW-1:0] rd_alloc_idx;
  logic [IdxW-1:0] rd_head_idx;
  logic            rd_room;
  logic            wr_room;
  logic [     7:0] wr_head_left;
  logic [  IdxW:0] rd_count;
  logic [  IdxW:0] wr_count;
  // verilator lint_on UNUSEDSIGNAL

  ag_axi_track #(
      .Depth(Outstanding)
  ) u_rd_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (ar_fire),
      .alloc_id_i (s_axi_arid_i),
      .alloc_len_i(s_axi_arlen_i),
      .alloc_idx_o(rd_alloc_idx),
      .room_o     (rd_room),
      .room_next_o(rd_room_next),
      .resp_i     (rd_resp),
      .resp_id_i  (rd_resp_id),
      .resp_last_i(rd_resp_last),
      .empty_o    (rd_empty),
      .head_idx_o (rd_head_idx),
      .head_id_o  (rd_head_id),
      .head_left_o(rd_head_left),
      .count_o    (rd_count)
  );

  ag_axi_track #(
      .Depth(Outstanding)
  ) u_wr_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (aw_fire),
      .alloc_id_i (s_axi_awid_i),
      .alloc_len_i('0),
      .alloc_idx_o(wr_alloc_idx),
      .room_o     (wr_room),
      .room_next_o(wr_room_next),
      .resp_i     (wr_resp),
      .resp_id_i  (wr_resp_id),
      .resp_last_i(1'b1),
      .empty_o    (wr_empty),
      .head_idx_o (wr_head_idx),
      .head_id_o  (wr_head_id),
      .head_left_o(wr_head_left),
      .count_o    (wr_count)
  );

  // AW AND AR QUEUES
  axi_addr_entry_t                  aw_entry;
  axi_addr_entry_t                  ar_entry;
  axi_addr_entry_t                  aw_head;
  axi_addr_entry_t                  ar_head;
  logic                             aw_ready_q;
  logic                             ar_ready_q;
  logic            [AddrCountW-1:0] aw_count_next;
  logic            [AddrCountW-1:0] ar_count_next;

  // verilator lint_off UNUSEDSIGNAL
  logic            [AddrCountW-1:0] aw_count;
  logic            [AddrCountW-1:0] ar_count;
  // verilator lint_on UNUSEDSIGNAL

  assign aw_fire = s_axi_awvalid_i && aw_ready_q;
  assign ar_fire = s_axi_arvalid_i && ar_ready_q;

  assign aw_entry = '{
          region: s_axi_awregion_i,
          qos: s_axi_awqos_i,
          prot: s_axi_awprot_i,
          cache: s_axi_awcache_i,
          lock: s_axi_awlock_i,
          burst: s_axi_awburst_i,
          size: s_axi_awsize_i,
          len: s_axi_awlen_i,
          addr: s_axi_awaddr_i,
          id: s_axi_awid_i
      };

  assign ar_entry = '{
          region: s_axi_arregion_i,
          qos: s_axi_arqos_i,
          prot: s_axi_arprot_i,
          cache: s_axi_arcache_i,
          lock: s_axi_arlock_i,
          burst: s_axi_arburst_i,
          size: s_axi_arsize_i,
          len: s_axi_arlen_i,
          addr: s_axi_araddr_i,
          id: s_axi_arid_i
      };

  ag_msg_fifo #(
      .Width($bits(axi_addr_entry_t)),
      .Depth(AddrDepth)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (aw_fire && !wr_abort_q && !down_q && !abort_start),
      .push_data_i (aw_entry),
      .pop_i       (aw_valid_o && aw_ready_i),
      .valid_o     (aw_valid_o),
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
      .push_i      (ar_fire && !rd_abort_q && !down_q && !abort_start),
      .push_data_i (ar_entry),
      .pop_i       (ar_valid_o && ar_ready_i),
      .valid_o     (ar_valid_o),
      .head_o      (ar_head),
      .count_o     (ar_count),
      .count_next_o(ar_count_next)
  );

  assign aw_msg_o = addr_msg(aw_head, CLS_AW);
  assign ar_msg_o = addr_msg(ar_head, CLS_AR);

  // W OWED TO ACCEPTED WRITES
  owed_entry_t                  owed_head;
  logic                         owed_valid;
  logic        [OwedCountW-1:0] owed_count_next;
  logic        [           7:0] w_beat_q;
  logic                         w_fire;
  logic                         w_last_beat;
  logic                         w_ready_q;

  // verilator lint_off UNUSEDSIGNAL
  logic        [OwedCountW-1:0] owed_count;
  // verilator lint_on UNUSEDSIGNAL

  owed_entry_t                  owed_new;

  assign w_fire      = s_axi_wvalid_i && w_ready_q;
  assign owed_new    = '{len: s_axi_awlen_i, idx: wr_alloc_idx};
  assign w_last_beat = w_beat_q == owed_head.len;

  ag_msg_fifo #(
      .Width($bits(owed_entry_t)),
      .Depth(Outstanding)
  ) u_owed_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (aw_fire),
      .push_data_i (owed_new),
      .pop_i       (w_fire && w_last_beat),
      .valid_o     (owed_valid),
      .head_o      (owed_head),
      .count_o     (owed_count),
      .count_next_o(owed_count_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last_beat ? '0 : w_beat_q + 1'b1;
    end
  end

  // W QUEUE
  axi_w_entry_t               w_head;
  axi_w_msg_t                 w_msg;
  logic         [WCountW-1:0] w_count_next;
  logic                       w_drop;

  // verilator lint_off UNUSEDSIGNAL
  logic         [WCountW-1:0] w_count;
  // verilator lint_on UNUSEDSIGNAL

  axi_w_entry_t               w_new;

  assign w_drop = wr_abort_q || down_q || abort_start;
  assign w_new  = '{data: s_axi_wdata_i, strb: s_axi_wstrb_i, last: s_axi_wlast_i};

  ag_msg_fifo #(
      .Width($bits(axi_w_entry_t)),
      .Depth(WDepth)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cold_start_i),
      .push_i      (w_fire && !w_drop),
      .push_data_i (w_new),
      .pop_i       (w_valid_o && w_ready_i),
      .valid_o     (w_valid_o),
      .head_o      (w_head),
      .count_o     (w_count),
      .count_next_o(w_count_next)
  );

  always_comb begin
    w_msg          = '0;
    w_msg.head.cls = CLS_W;
    w_msg.head.len = LenData;
    w_msg.last     = w_head.last;
    w_msg.strb     = w_head.strb;
    w_msg.data     = w_head.data;
  end

  assign w_msg_o = w_msg;

  // REQUEST READY
  // Owed W beats of aborted writes are taken and dropped even while the link is down, so
  // that their SLVERR responses can be given.
  logic rd_normal_d;
  logic wr_normal_d;

  assign rd_normal_d = link_up_i && !cold_start_i && !rd_abort_d;
  assign wr_normal_d = link_up_i && !cold_start_i && !wr_abort_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
    end else begin
      aw_ready_q <= enable_i && wr_room_next
                    && (down_d || (wr_normal_d && aw_count_next < AddrCountW'(AddrDepth)));
      ar_ready_q <= enable_i && rd_room_next
                    && (down_d || (rd_normal_d && ar_count_next < AddrCountW'(AddrDepth)));
      w_ready_q  <= owed_count_next != '0
                    && (down_d || wr_abort_d || (wr_normal_d && w_count_next < WCountW'(WDepth)));
    end
  end

  assign s_axi_awready_o = aw_ready_q;
  assign s_axi_arready_o = ar_ready_q;
  assign s_axi_wready_o  = w_ready_q;

  // R FROM THE LINK
  axi_r_entry_t                  r_in;
  axi_r_entry_t                  r_head;
  // verilator lint_off UNUSEDSIGNAL
  axi_r_msg_t                    r_msg;  // reserved bits
  // verilator lint_on UNUSEDSIGNAL
  logic                          r_fifo_valid;
  logic         [RespCountW-1:0] r_count_next;
  logic                          r_class_ready_q;

  // verilator lint_off UNUSEDSIGNAL
  logic         [RespCountW-1:0] r_count;
  // verilator lint_on UNUSEDSIGNAL

  assign r_msg = axi_r_msg_t'(r_msg_i);
  assign r_in  = '{data: r_msg.data, last: r_msg.last, resp: r_msg.resp, id: r_msg.id};

  // R OUTPUT
  axi_r_entry_t r_out_q;
  logic         r_out_valid_q;
  logic         r_out_free;
  logic         r_load_abort;
  logic         r_load_fifo;

  assign r_out_free   = !r_out_valid_q || s_axi_rready_i;
  assign r_load_abort = r_out_free && rd_abort_q && !rd_empty;
  assign r_load_fifo  = r_out_free && !drop_r && r_fifo_valid;

  ag_msg_fifo #(
      .Width($bits(axi_r_entry_t)),
      .Depth(RespDepth)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort_start),
      .push_i      (r_valid_i && !drop_r),
      .push_data_i (r_in),
      .pop_i       (r_load_fifo),
      .valid_o     (r_fifo_valid),
      .head_o      (r_head),
      .count_o     (r_count),
      .count_next_o(r_count_next)
  );

  assign rd_resp      = r_load_abort || r_load_fifo;
  assign rd_resp_id   = r_load_abort ? rd_head_id : r_head.id;
  assign rd_resp_last = r_load_abort ? rd_head_left == '0 : r_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_out_q         <= '0;
      r_out_valid_q   <= 1'b0;
      r_class_ready_q <= 1'b0;
    end else begin
      r_class_ready_q <= RespCountW'(RespDepth) - r_count_next >= RespCountW'(RxRoom);
      if (r_load_abort) begin
        r_out_q       <= '{data: '0, last: rd_head_left == '0, resp: RespSlvErr, id: rd_head_id};
        r_out_valid_q <= 1'b1;
      end else if (r_load_fifo) begin
        r_out_q       <= r_head;
        r_out_valid_q <= 1'b1;
      end else if (s_axi_rready_i) begin
        r_out_valid_q <= 1'b0;
      end
    end
  end

  assign r_class_ready_o = r_class_ready_q;
  assign s_axi_rvalid_o  = r_out_valid_q;
  assign s_axi_rid_o     = r_out_q.id;
  assign s_axi_rdata_o   = r_out_q.data;
  assign s_axi_rresp_o   = r_out_q.resp;
  assign s_axi_rlast_o   = r_out_q.last;

  // B FROM THE LINK
  axi_b_entry_t                  b_in;
  axi_b_entry_t                  b_head;
  // verilator lint_off UNUSEDSIGNAL
  axi_b_msg_t                    b_msg;  // reserved bits and padding
  // verilator lint_on UNUSEDSIGNAL
  logic                          b_fifo_valid;
  logic         [RespCountW-1:0] b_count_next;
  logic                          b_class_ready_q;
  logic                          wr_head_w_done;

  // verilator lint_off UNUSEDSIGNAL
  logic         [RespCountW-1:0] b_count;
  // verilator lint_on UNUSEDSIGNAL

  assign b_msg          = axi_b_msg_t'(b_msg_i);
  assign b_in           = '{resp: b_msg.resp, id: b_msg.id};
  assign wr_head_w_done = !(owed_valid && owed_head.idx == wr_head_idx);

  // B OUTPUT
  axi_b_entry_t b_out_q;
  logic         b_out_valid_q;
  logic         b_out_free;
  logic         b_load_abort;
  logic         b_load_fifo;

  assign b_out_free   = !b_out_valid_q || s_axi_bready_i;
  assign b_load_abort = b_out_free && wr_abort_q && !wr_empty && wr_head_w_done;
  assign b_load_fifo  = b_out_free && !drop_b && b_fifo_valid;

  ag_msg_fifo #(
      .Width($bits(axi_b_entry_t)),
      .Depth(RespDepth)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort_start),
      .push_i      (b_valid_i && !drop_b),
      .push_data_i (b_in),
      .pop_i       (b_load_fifo),
      .valid_o     (b_fifo_valid),
      .head_o      (b_head),
      .count_o     (b_count),
      .count_next_o(b_count_next)
  );

  assign wr_resp    = b_load_abort || b_load_fifo;
  assign wr_resp_id = b_load_abort ? wr_head_id : b_head.id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_out_q         <= '0;
      b_out_valid_q   <= 1'b0;
      b_class_ready_q <= 1'b0;
    end else begin
      b_class_ready_q <= RespCountW'(RespDepth) - b_count_next >= RespCountW'(RxRoom);
      if (b_load_abort) begin
        b_out_q       <= '{resp: RespSlvErr, id: wr_head_id};
        b_out_valid_q <= 1'b1;
      end else if (b_load_fifo) begin
        b_out_q       <= b_head;
        b_out_valid_q <= 1'b1;
      end else if (s_axi_bready_i) begin
        b_out_valid_q <= 1'b0;
      end
    end
  end

  assign b_class_ready_o = b_class_ready_q;
  assign s_axi_bvalid_o  = b_out_valid_q;
  assign s_axi_bid_o     = b_out_q.id;
  assign s_axi_bresp_o   = b_out_q.resp;

  // SLVERR COUNT
  // counted in the cycle the completion first shows on the port
  logic [1:0] slverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slverr_q <= '0;
    end else begin
      slverr_q <= 2'(r_load_abort && rd_head_left == '0) + 2'(b_load_abort);
    end
  end

  assign slverr_o = slverr_q;

  // ASSERTIONS
  `AG_ASSERT(AwStable, s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i)
  `AG_ASSERT(ArStable, s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i)
  `AG_ASSERT(WLastRight, w_fire |-> s_axi_wlast_i == w_last_beat)
  `AG_ASSERT(WOnlyOwed, w_fire |-> owed_valid)
  `AG_ASSERT(RValidHeld, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable
                         ({s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}))
  `AG_ASSERT(BValidHeld, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable
                         ({s_axi_bid_o, s_axi_bresp_o}))
  `AG_ASSERT(RRoomKept, r_valid_i && !drop_r |-> r_count < RespCountW'(RespDepth) || r_load_fifo)
  `AG_ASSERT(BRoomKept, b_valid_i && !drop_b |-> b_count < RespCountW'(RespDepth) || b_load_fifo)
  `AG_ASSERT(RClassRight, r_valid_i |-> r_msg.head.cls == CLS_R && r_msg.head.len == LenData)
  `AG_ASSERT(BClassRight, b_valid_i |-> b_msg.head.cls == CLS_B && b_msg.head.len == LenResp)
  `AG_ASSERT(NoNewWhileAborting, ar_fire && !down_q |-> !rd_abort_q)
  `AG_ASSERT(NoNewWriteWhileAborting, aw_fire && !down_q |-> !wr_abort_q)
  `AG_ASSERT(AcceptOnlyWhenUp, (aw_fire || ar_fire) |-> $past(link_up_i || down_d))
  `AG_ASSERT(
      NoTakeAtCold,
      !(cold_start_i && ((aw_valid_o && aw_ready_i) || (w_valid_o && w_ready_i) || (ar_valid_o && ar_ready_i))))
  `AG_ASSERT_KNOWN(ReadyKnown, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o})
  `AG_ASSERT_KNOWN(ValidKnown, {s_axi_rvalid_o, s_axi_bvalid_o, aw_valid_o, w_valid_o, ar_valid_o})
  `AG_COVER(ColdWithReads, cold_start_i && !rd_empty)
  `AG_COVER(ColdWithWrites, cold_start_i && !wr_empty)
  `AG_COVER(ReadsFull, rd_count == (IdxW + 1)'(Outstanding))
  `AG_COVER(SlvErrRead, r_load_abort)
  `AG_COVER(DroppedOwedW, w_fire && w_drop)

endmodule
