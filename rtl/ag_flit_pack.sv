// Slot packer for the next payload flit.
module ag_flit_pack
  import ag_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   cold_start_i,
    input width_e width_i,

    // PICKS FROM AG_ARB
    input  logic       pick_valid_i,
    input  msg_t       pick_msg_i,
    output logic       pick_ready_o,
    output logic [3:0] pack_slots_free_o,

    // PACKED FLIT TO THE SEND PATH
    input  logic                                 take_i,
    output logic       [         3:0]            count_o,
    output slot_code_e [NumSlots-1:0]            map_o,
    output logic       [NumSlots-1:0][SlotW-1:0] slots_o
);

  `include "ag_assert.svh"

  localparam int unsigned SlotIdxW = 4;

  typedef logic [NumSlots-1:0][SlotW-1:0] slots_t;
  typedef slot_code_e [NumSlots-1:0] codes_t;

  localparam codes_t EmptyMap = codes_t'({NumSlots{SLOT_EMPTY}});

  logic [SlotIdxW-1:0] used_q, used_d;  // slots filled
  logic [3:0] count_q, count_d;
  logic [3:0] free_q, free_d;
  codes_t map_q, map_d;
  slots_t slots_q, slots_d;

  logic [SlotIdxW-1:0] length;
  logic                accept;
  logic [SlotIdxW-1:0] base;

  // HANDSHAKE
  // A pick is taken only if it fits, so the arbiter may offer a message longer than the free space and wait.
  assign length       = SlotIdxW'(pick_msg_i[6:4]);  // msg_head_t.len
  assign pick_ready_o = (length <= free_q);
  assign accept       = pick_valid_i && pick_ready_o;

  // PLACEMENT
  // A take hands the current flit to the send path, and a pick in the same cycle opens the next one.
  always_comb begin
    if (take_i) begin
      base    = '0;
      count_d = '0;
      map_d   = EmptyMap;
      slots_d = '0;
    end else begin
      base    = used_q;
      count_d = count_q;
      map_d   = map_q;
      slots_d = slots_q;
    end
    used_d = base;

    if (accept) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        for (int unsigned j = 0; j < MaxMsgSlots; j++) begin
          if ((SlotIdxW'(j) < length) && (base + SlotIdxW'(j) == SlotIdxW'(s))) begin
            map_d[s]   = (j == 0) ? SLOT_HEAD : SLOT_BODY;
            slots_d[s] = pick_msg_i[SlotW*j+:SlotW];
          end
        end
      end
      used_d  = base + length;
      count_d = count_d + 4'd1;
    end

    free_d = 4'(NumSlots) - used_d;
    if (count_d >= width_msg_cap(width_i)) begin
      free_d = '0;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      count_q <= '0;
      free_q  <= '0;
      map_q   <= EmptyMap;
    end else if (cold_start_i) begin
      used_q  <= '0;
      count_q <= '0;
      free_q  <= 4'(NumSlots);
      map_q   <= EmptyMap;
    end else begin
      used_q  <= used_d;
      count_q <= count_d;
      free_q  <= free_d;
      map_q   <= map_d;
    end
  end

  // empty slots hold zero, so the payload is cleared with the map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else if (cold_start_i) begin
      slots_q <= '0;
    end else begin
      slots_q <= slots_d;
    end
  end

  assign pack_slots_free_o = free_q;
  assign count_o           = count_q;
  assign map_o             = map_q;
  assign slots_o           = slots_q;

  // ASSERTIONS
  `AG_ASSERT(PickLength, pick_valid_i |-> (length >= 4'd1) && (length <= 4'(MaxMsgSlots)))
  `AG_ASSERT(FreeMatchesUsed, (free_q == '0) || (free_q == 4'(NumSlots) - used_q))
  `AG_ASSERT(CountNotAboveUsed, count_q <= used_q)
  `AG_ASSERT_KNOWN(ReadyKnown, pick_ready_o)

endmodule
