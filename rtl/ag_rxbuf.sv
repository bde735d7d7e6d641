// Shared receive buffer with one linked list per class and a free list.
module ag_rxbuf
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i, // every entry free

    input  logic wr_valid_i,  // class from the message head
    input  msg_t wr_msg_i,
    output logic full_o,

    input  logic [NumClasses-1:0] rd_class_ready_i,
    output logic                  rd_valid_o,        // RxBufRdLat after the pick
    output msg_t                  rd_msg_o,
    output logic [NumClasses-1:0] freed_o,           // pulse: an entry of this class was read

    output logic [     RxBufAw:0]            used_o,
    output logic [NumClasses-1:0][RxBufAw:0] class_used_o
);

  `include "ag_assert.svh"

  typedef logic [RxBufAw-1:0] entry_t;
  typedef logic [RxBufAw:0] count_t;
  typedef logic [NumClasses-1:0] class_vec_t;

  localparam count_t Depth = count_t'(RxBufDepth);

  // STATE
  entry_t     [RxBufDepth-1:0] free_q;  // free entry ring
  entry_t     [RxBufDepth-1:0] free_d;
  entry_t                      free_head_q;
  entry_t                      free_head_d;
  entry_t                      free_tail_q;
  entry_t                      free_tail_d;
  count_t                      used_q;
  count_t                      used_d;

  entry_t     [RxBufDepth-1:0] next_q;  // link of every entry
  entry_t     [RxBufDepth-1:0] next_d;
  entry_t     [NumClasses-1:0] head_q;
  entry_t     [NumClasses-1:0] head_d;
  entry_t     [NumClasses-1:0] tail_q;
  entry_t     [NumClasses-1:0] tail_d;
  count_t     [NumClasses-1:0] count_q;
  count_t     [NumClasses-1:0] count_d;

  class_vec_t                  rr_mask_q;  // classes after the last one read
  class_vec_t                  rr_mask_d;
  logic                        rd_issue_q;
  logic                        rd_valid_q;
  msg_t                        rd_msg_q;
  class_vec_t                  freed_q;

  // WRITE SIDE
  // verilator lint_off UNUSEDSIGNAL
  msg_head_t                   wr_head;  // reserved bit unused
  // verilator lint_on UNUSEDSIGNAL
  logic                        wr_class_ok;
  logic                        wr_en;
  entry_t                      wr_entry;
  class_vec_t                  wr_hit;

  assign wr_head     = msg_head_t'(wr_msg_i[$bits(msg_head_t)-1:0]);
  assign wr_class_ok = 32'(wr_head.cls) < NumClasses;
  assign wr_en       = wr_valid_i && !flush_i && !full_o && wr_class_ok;
  assign wr_entry    = free_q[free_head_q];

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      wr_hit[c] = wr_en && (32'(wr_head.cls) == c);
    end
  end

  // READ PICK
  class_vec_t rd_request;
  class_vec_t rd_upper;
  class_vec_t rd_pool;
  class_vec_t rd_grant;
  logic       rd_en;
  entry_t     rd_entry;
  entry_t     rd_next;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      rd_request[c] = (count_q[c] != '0) && rd_class_ready_i[c] && !flush_i;
    end
    rd_upper = rd_request & rr_mask_q;
    rd_pool  = (rd_upper != '0) ? rd_upper : rd_request;
    rd_grant = rd_pool & (~rd_pool + class_vec_t'(1));
    rd_en    = rd_grant != '0;

    rd_entry = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (rd_grant[c]) begin
        rd_entry = head_q[c];
      end
    end
    rd_next   = next_q[rd_entry];

    rr_mask_d = rr_mask_q;
    if (rd_en) begin
      rr_mask_d = ~(rd_grant | (rd_grant - class_vec_t'(1)));
    end
  end

  // LIST UPDATE
  always_comb begin
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    next_d  = next_q;

    for (int unsigned c = 0; c < NumClasses; c++) begin
      count_d[c] = count_q[c] + count_t'(wr_hit[c]) - count_t'(rd_grant[c]);

      if (wr_hit[c]) begin
        tail_d[c] = wr_entry;
        if (count_q[c] != '0) begin
          next_d[tail_q[c]] = wr_entry;
        end
      end

      // An append to a list whose last entry is read in the same cycle becomes the new head.
      if (wr_hit[c] && (count_q[c] == '0 || (count_q[c] == count_t'(1) && rd_grant[c]))) begin
        head_d[c] = wr_entry;
      end else if (rd_grant[c]) begin
        head_d[c] = rd_next;
      end
    end
  end

  // FREE LIST UPDATE
  always_comb begin
    free_d      = free_q;
    free_head_d = free_head_q;
    free_tail_d = free_tail_q;

    if (wr_en) begin
      free_head_d = free_head_q + entry_t'(1);
    end
    if (rd_en) begin
      free_d[free_tail_q] = rd_entry;
      free_tail_d         = free_tail_q + entry_t'(1);
    end

    used_d = used_q + count_t'(wr_en) - count_t'(rd_en);
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < RxBufDepth; e++) begin
        free_q[e] <= entry_t'(e);
        next_q[e] <= '0;
      end
      free_head_q <= '0;
      free_tail_q <= '0;
      used_q      <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      rr_mask_q   <= '0;
    end else if (flush_i) begin
      for (int unsigned e = 0; e < RxBufDepth; e++) begin
        free_q[e] <= entry_t'(e);
      end
      free_head_q <= '0;
      free_tail_q <= '0;
      used_q      <= '0;
      count_q     <= '0;
      rr_mask_q   <= '0;
    end else begin
      free_q      <= free_d;
      free_head_q <= free_head_d;
      free_tail_q <= free_tail_d;
      used_q      <= used_d;
      next_q      <= next_d;
      head_q      <= head_d;
      tail_q      <= tail_d;
      count_q     <= count_d;
      rr_mask_q   <= rr_mask_d;
    end
  end

  // READ PIPELINE
  // Reads picked before a flush still complete, because the protocol side counts them as in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issue_q <= 1'b0;
      rd_valid_q <= 1'b0;
      freed_q    <= '0;
    end else begin
      rd_issue_q <= rd_en;
      rd_valid_q <= rd_issue_q;
      freed_q    <= rd_grant;
    end
  end

  // MESSAGE RAM
  msg_t ram_rd_data;

  ag_ram_1r1w #(
      .Depth(RxBufDepth),
      .Width(MsgW)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_entry),
      .wr_data_i(wr_msg_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_entry),
      .rd_data_o(ram_rd_data)
  );

  // Read data is a datapath register and is not reset.
  always_ff @(posedge clk_i) begin
    if (rd_issue_q) begin
      rd_msg_q <= ram_rd_data;
    end
  end

  // OUTPUTS
  assign full_o       = used_q == Depth;
  assign rd_valid_o   = rd_valid_q;
  assign rd_msg_o     = rd_msg_q;
  assign freed_o      = freed_q;
  assign used_o       = used_q;
  assign class_used_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  count_t     count_sum;
  entry_t     free_span;
  class_vec_t last_entry;

  always_comb begin
    count_sum = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      count_sum     = count_sum + count_q[c];
      last_entry[c] = count_q[c] == count_t'(1);
    end
  end

  assign free_span = free_tail_q - free_head_q;

  `AG_ASSERT(NoOverflow, wr_valid_i && !flush_i |-> !full_o)
  `AG_ASSERT(WriteClassKnown, wr_valid_i |-> wr_class_ok)
  `AG_ASSERT(WriteLenKnown, wr_valid_i |-> wr_head.len inside {[3'd1 : 3'd5]})
  `AG_ASSERT_KNOWN(WriteValidKnown, wr_valid_i)
  `AG_ASSERT_KNOWN(ReadyKnown, rd_class_ready_i)
  `AG_ASSERT(UsedIsSum, used_q == count_sum)
  `AG_ASSERT(UsedBound, used_q <= Depth)
  `AG_ASSERT(FreeRingCount, entry_t'(Depth - used_q) == free_span)
  `AG_ASSERT(FreeRingFull, (used_q == '0) |-> (free_head_q == free_tail_q))
  `AG_ASSERT(ReadOneHot, $onehot0(rd_grant))
  `AG_ASSERT(ReadNonEmpty, rd_en |-> (rd_grant & rd_request) == rd_grant)
  `AG_ASSERT(ReadWriteApart, rd_en && wr_en |-> rd_entry != wr_entry)
  `AG_ASSERT(ReadLatency, rd_en |-> ##2 rd_valid_o)
  `AG_ASSERT(FreedOneHot, $onehot0(freed_o))
  `AG_ASSERT_KNOWN(ReadValidKnown, rd_valid_o)
  `AG_ASSERT_KNOWN(ReadMsgKnown, rd_valid_o ? rd_msg_o : '0)

  `AG_COVER(BufferFull, full_o)
  `AG_COVER(LastEntryReadAndAppend,
            rd_en && wr_en && (rd_grant == wr_hit) && ((rd_grant & last_entry) != '0))
  `AG_COVER(FlushWithReadInFlight, flush_i && rd_issue_q)
`endif

endmodule
