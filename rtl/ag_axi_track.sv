// Transaction trackers of one AXI direction, kept in acceptance order and in order per ID.
module ag_axi_track #(
    parameter  int unsigned Depth = 32,
    localparam int unsigned IdxW  = $clog2(Depth),
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION AT THE REQUEST TRANSFER
    input  logic            alloc_i,
    input  logic [     7:0] alloc_id_i,
    input  logic [     7:0] alloc_len_i,  // beats minus one, zero for writes
    output logic [IdxW-1:0] alloc_idx_o,
    output logic            room_o,       // a tracker is free
    output logic            room_next_o,  // a tracker stays free after this cycle

    // RESPONSE BEAT COMMITTED TO THE PORT
    input logic       resp_i,
    input logic [7:0] resp_id_i,
    input logic       resp_last_i,

    // OLDEST TRACKED TRANSACTION
    output logic            empty_o,
    output logic [IdxW-1:0] head_idx_o,
    output logic [     7:0] head_id_o,
    output logic [     7:0] head_left_o,  // beats still to give after the next one
    output logic [CntW-1:0] count_o
);

  `include "ag_assert.svh"

  // TRACKER STATE
  logic [Depth-1:0]           valid_q;
  logic [Depth-1:0][     7:0] id_q;
  logic [Depth-1:0][     7:0] len_q;
  logic [Depth-1:0][     7:0] done_q;  // beats given
  logic [Depth-1:0]           id_head_q;  // oldest tracked of its ID
  logic [Depth-1:0]           id_tail_q;  // newest tracked of its ID
  logic [Depth-1:0][IdxW-1:0] id_next_q;
  logic [Depth-1:0][IdxW-1:0] age_next_q;
  logic [Depth-1:0][IdxW-1:0] age_prev_q;
  logic [ IdxW-1:0]           age_head_q;
  logic [ IdxW-1:0]           age_tail_q;
  logic [ CntW-1:0]           count_q;

  logic [Depth-1:0]           valid_d;
  logic [Depth-1:0][     7:0] id_d;
  logic [Depth-1:0][     7:0] len_d;
  logic [Depth-1:0][     7:0] done_d;
  logic [Depth-1:0]           id_head_d;
  logic [Depth-1:0]           id_tail_d;
  logic [Depth-1:0][IdxW-1:0] id_next_d;
  logic [Depth-1:0][IdxW-1:0] age_next_d;
  logic [Depth-1:0][IdxW-1:0] age_prev_d;
  logic [ IdxW-1:0]           age_head_d;
  logic [ IdxW-1:0]           age_tail_d;
  logic [ CntW-1:0]           count_d;

  // FREE TRACKER
  logic [ IdxW-1:0]           free_idx;
  logic                       free_any;

  always_comb begin
    free_idx = '0;
    free_any = 1'b0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_idx = IdxW'(i);
        free_any = 1'b1;
      end
    end
  end

  // RESPONSE MATCH
  // Responses of one ID come back in request order, so a beat always belongs to its ID's head.
  logic [Depth-1:0] resp_hit;
  logic [ IdxW-1:0] resp_idx;
  logic             resp_free;

  always_comb begin
    resp_idx = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      resp_hit[i] = valid_q[i] && id_head_q[i] && id_q[i] == resp_id_i;
      if (resp_hit[i]) begin
        resp_idx = IdxW'(i);
      end
    end
  end

  assign resp_free = resp_i && resp_last_i && resp_hit != '0;

  // ID TAIL MATCH FOR A NEW TRACKER
  logic [Depth-1:0] tail_hit;
  logic [ IdxW-1:0] tail_idx;
  logic             tail_found;

  always_comb begin
    tail_idx   = '0;
    tail_found = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      tail_hit[i] = valid_q[i] && id_tail_q[i] && id_q[i] == alloc_id_i
                    && !(resp_free && resp_idx == IdxW'(i));
      if (tail_hit[i]) begin
        tail_idx   = IdxW'(i);
        tail_found = 1'b1;
      end
    end
  end

  // NEXT STATE
  logic [IdxW-1:0] tail_after_free;
  logic            empty_after_free;

  always_comb begin
    valid_d          = valid_q;
    id_d             = id_q;
    len_d            = len_q;
    done_d           = done_q;
    id_head_d        = id_head_q;
    id_tail_d        = id_tail_q;
    id_next_d        = id_next_q;
    age_next_d       = age_next_q;
    age_prev_d       = age_prev_q;
    age_head_d       = age_head_q;
    age_tail_d       = age_tail_q;
    count_d          = count_q;
    tail_after_free  = age_tail_q;
    empty_after_free = count_q == '0;

    // beat given
    if (resp_i && resp_hit != '0 && !resp_last_i) begin
      done_d[resp_idx] = done_q[resp_idx] + 1'b1;
    end

    // unlink a finished transaction
    if (resp_free) begin
      valid_d[resp_idx] = 1'b0;
      if (!id_tail_q[resp_idx]) begin
        id_head_d[id_next_q[resp_idx]] = 1'b1;
      end
      if (count_q == CntW'(1)) begin
        empty_after_free = 1'b1;
      end else if (resp_idx == age_head_q) begin
        age_head_d = age_next_q[resp_idx];
      end else if (resp_idx == age_tail_q) begin
        tail_after_free = age_prev_q[resp_idx];
        age_tail_d      = age_prev_q[resp_idx];
      end else begin
        age_next_d[age_prev_q[resp_idx]] = age_next_q[resp_idx];
        age_prev_d[age_next_q[resp_idx]] = age_prev_q[resp_idx];
      end
    end

    // append a new transaction
    if (alloc_i) begin
      valid_d[free_idx]   = 1'b1;
      id_d[free_idx]      = alloc_id_i;
      len_d[free_idx]     = alloc_len_i;
      done_d[free_idx]    = '0;
      id_head_d[free_idx] = !tail_found;
      id_tail_d[free_idx] = 1'b1;
      if (tail_found) begin
        id_tail_d[tail_idx] = 1'b0;
        id_next_d[tail_idx] = free_idx;
      end
      if (empty_after_free) begin
        age_head_d = free_idx;
      end else begin
        age_next_d[tail_after_free] = free_idx;
        age_prev_d[free_idx]        = tail_after_free;
      end
      age_tail_d = free_idx;
    end

    count_d = count_q + CntW'(alloc_i) - CntW'(resp_free);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      id_q       <= '0;
      len_q      <= '0;
      done_q     <= '0;
      id_head_q  <= '0;
      id_tail_q  <= '0;
      id_next_q  <= '0;
      age_next_q <= '0;
      age_prev_q <= '0;
      age_head_q <= '0;
      age_tail_q <= '0;
      count_q    <= '0;
    end else begin
      valid_q    <= valid_d;
      id_q       <= id_d;
      len_q      <= len_d;
      done_q     <= done_d;
      id_head_q  <= id_head_d;
      id_tail_q  <= id_tail_d;
      id_next_q  <= id_next_d;
      age_next_q <= age_next_d;
      age_prev_q <= age_prev_d;
      age_head_q <= age_head_d;
      age_tail_q <= age_tail_d;
      count_q    <= count_d;
    end
  end

  // OUTPUTS
  assign alloc_idx_o = free_idx;
  assign room_o      = free_any;
  assign room_next_o = count_d < CntW'(Depth);
  assign empty_o     = count_q == '0;
  assign head_idx_o  = age_head_q;
  assign head_id_o   = id_q[age_head_q];
  assign head_left_o = len_q[age_head_q] - done_q[age_head_q];
  assign count_o     = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Acceptance stamps for the order checks, in simulation only.
  longint unsigned accepted;
  longint unsigned stamp[Depth];
  logic older_of_id;  // a tracker of the freed one's ID was accepted before it
  logic older_than_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted <= 0;
    end else if (alloc_i) begin
      accepted        <= accepted + 1;
      stamp[free_idx] <= accepted;
    end
  end

  always_comb begin
    older_of_id     = 1'b0;
    older_than_head = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (valid_q[i] && (id_q[i] == id_q[resp_idx]) && (stamp[i] < stamp[resp_idx])) begin
        older_of_id = 1'b1;
      end
      if (valid_q[i] && (stamp[i] < stamp[age_head_q])) begin
        older_than_head = 1'b1;
      end
    end
  end

  `AG_ASSERT(FreedOldestOfId, resp_free |-> !older_of_id)
  `AG_ASSERT(HeadOldest, count_q != '0 |-> !older_than_head)
`endif
  `AG_ASSERT(RoomMatchesCount, room_o == (count_q < CntW'(Depth)))
  `AG_ASSERT(AllocOnlyWithRoom, alloc_i |-> free_any)
  `AG_ASSERT(RespTracked, resp_i |-> resp_hit != '0)
  `AG_ASSERT(RespOneHit, resp_i |-> $onehot0(resp_hit))
  `AG_ASSERT(RespNotPastLen,
             resp_i && resp_hit != '0 && !resp_last_i |-> done_q[resp_idx] < len_q[resp_idx])
  `AG_ASSERT(LastOnLastBeat, resp_free |-> done_q[resp_idx] == len_q[resp_idx])
  `AG_ASSERT(CountMatches, $countones(valid_q) == 32'(count_q))
  `AG_ASSERT(HeadValid, count_q != '0 |-> valid_q[age_head_q] && valid_q[age_tail_q])
  `AG_ASSERT(OldestIsIdHead, count_q != '0 |-> id_head_q[age_head_q])
  `AG_ASSERT(TailLinksHead, count_q == CntW'(1) |-> age_head_q == age_tail_q)
  `AG_ASSERT_KNOWN(CountKnown, count_q)
  `AG_COVER(Full, count_q == CntW'(Depth))
  `AG_COVER(FreeInMiddle,
            resp_free && count_q > CntW'(2) && resp_idx != age_head_q && resp_idx != age_tail_q)
  `AG_COVER(AllocAndFreeTail, alloc_i && resp_free && resp_idx == age_tail_q)

endmodule
