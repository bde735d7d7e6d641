// Proof harness of ag_axi_track: acceptance order per ID, the drain after a cold link-up and the depth limit.
module ag_fv_axi_track #(
    parameter int unsigned Depth = 4
) (
    input logic       clk_i,
    input logic       alloc_i,
    input logic [1:0] alloc_id_i,
    input logic [1:0] alloc_len_i,
    input logic       resp_i,
    input logic [1:0] resp_id_i,
    input logic       drain_i       // the cold link-up drain starts and stays
);

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);

  typedef logic [IdxW-1:0] idx_t;

  // RESET IN THE FIRST CYCLE
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // DESIGN
  // In the drain the port answers the oldest tracker with its ID, and the last beat when nothing is left.
  logic drain_q;
  logic drain;
  logic resp_id_any;
  logic [7:0] resp_id;
  logic resp_last;
  idx_t alloc_idx;
  logic room;
  logic room_next;
  logic empty;
  idx_t head_idx;
  logic [7:0] head_id;
  logic [7:0] head_left;
  logic [CntW-1:0] count;

  assign drain   = drain_q || drain_i;
  assign resp_id = drain ? head_id : 8'(resp_id_i);

  ag_axi_track #(
      .Depth(Depth)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc_i),
      .alloc_id_i (8'(alloc_id_i)),
      .alloc_len_i(8'(alloc_len_i)),
      .alloc_idx_o(alloc_idx),
      .room_o     (room),
      .room_next_o(room_next),
      .resp_i     (resp_i),
      .resp_id_i  (resp_id),
      .resp_last_i(resp_last),
      .empty_o    (empty),
      .head_idx_o (head_idx),
      .head_id_o  (head_id),
      .head_left_o(head_left),
      .count_o    (count)
  );

  // REFERENCE
  // Every tracker in the reference knows which trackers were accepted before it. A response beat belongs to
  // the oldest tracker of its ID, and its last beat frees that tracker.
  logic [Depth-1:0] ref_valid_q;
  logic [Depth-1:0][1:0] ref_id_q;
  logic [Depth-1:0][1:0] ref_len_q;
  logic [Depth-1:0][1:0] ref_done_q;
  logic [Depth-1:0][Depth-1:0] older_q;  // [i][j]: i was accepted before j
  logic [Depth-1:0] id_oldest;
  logic [Depth-1:0] all_oldest;
  logic [Depth-1:0] ref_valid_after;
  idx_t resp_idx;
  idx_t oldest_idx;
  logic resp_free;
  logic [CntW-1:0] ref_count;
  logic [CntW-1:0] ref_count_next;
  logic [$clog2(
4 * Depth + 2
)-1:0] drain_beats_q;  // answered drain cycles in a row, nothing accepted

  always_comb begin
    resp_idx    = '0;
    oldest_idx  = '0;
    resp_id_any = 1'b0;
    ref_count   = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      id_oldest[i]  = ref_valid_q[i] && (8'(ref_id_q[i]) == resp_id);
      all_oldest[i] = ref_valid_q[i];
      for (int unsigned j = 0; j < Depth; j++) begin
        if (ref_valid_q[j] && older_q[j][i]) begin
          all_oldest[i] = 1'b0;
          if (ref_id_q[j] == ref_id_q[i]) id_oldest[i] = 1'b0;
        end
      end
      if (id_oldest[i]) begin
        resp_idx    = idx_t'(i);
        resp_id_any = 1'b1;
      end
      if (all_oldest[i]) oldest_idx = idx_t'(i);
      ref_count = ref_count + CntW'(ref_valid_q[i]);
    end
  end

  // first and last of each ID, and the neighbours in acceptance order overall and within the ID
  logic [Depth-1:0] id_first;
  logic [Depth-1:0] id_last;
  logic [Depth-1:0] age_last;
  idx_t id_after[Depth];
  idx_t age_after[Depth];
  idx_t age_before[Depth];
  idx_t youngest_idx;

  always_comb begin
    youngest_idx = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      id_first[i]   = 1'b1;
      id_last[i]    = 1'b1;
      age_last[i]   = 1'b1;
      id_after[i]   = '0;
      age_after[i]  = '0;
      age_before[i] = '0;
      for (int unsigned j = 0; j < Depth; j++) begin
        if (ref_valid_q[j] && older_q[j][i] && (ref_id_q[j] == ref_id_q[i])) id_first[i] = 1'b0;
        if (ref_valid_q[j] && older_q[i][j] && (ref_id_q[j] == ref_id_q[i])) id_last[i] = 1'b0;
        if (ref_valid_q[j] && older_q[i][j]) age_last[i] = 1'b0;
      end
      for (int unsigned j = 0; j < Depth; j++) begin
        logic between_id;
        logic between_age;
        logic between_before;
        between_id     = 1'b0;
        between_age    = 1'b0;
        between_before = 1'b0;
        for (int unsigned m = 0; m < Depth; m++) begin
          if (ref_valid_q[m] && older_q[i][m] && older_q[m][j]) begin
            between_age = 1'b1;
            if (ref_id_q[m] == ref_id_q[i]) between_id = 1'b1;
          end
          if (ref_valid_q[m] && older_q[j][m] && older_q[m][i]) between_before = 1'b1;
        end
        if (ref_valid_q[j] && older_q[i][j] && (ref_id_q[j] == ref_id_q[i]) && !between_id) begin
          id_after[i] = idx_t'(j);
        end
        if (ref_valid_q[j] && older_q[i][j] && !between_age) age_after[i] = idx_t'(j);
        if (ref_valid_q[j] && older_q[j][i] && !between_before) age_before[i] = idx_t'(j);
      end
      if (ref_valid_q[i] && age_last[i]) youngest_idx = idx_t'(i);
    end
  end

  assign resp_last = drain ? (head_left == '0) : (ref_done_q[resp_idx] == ref_len_q[resp_idx]);
  assign resp_free = resp_i && resp_last;

  always_comb begin
    ref_valid_after = ref_valid_q;
    if (resp_free) ref_valid_after[resp_idx] = 1'b0;
  end

  assign ref_count_next = ref_count + CntW'(alloc_i) - CntW'(resp_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q       <= 1'b0;
      ref_valid_q   <= '0;
      ref_id_q      <= '0;
      ref_len_q     <= '0;
      ref_done_q    <= '0;
      older_q       <= '0;
      drain_beats_q <= '0;
    end else begin
      if (drain && resp_i && !alloc_i && (ref_count != '0)) begin
        drain_beats_q <= drain_beats_q + 1'b1;
      end else begin
        drain_beats_q <= '0;
      end

      drain_q     <= drain;
      ref_valid_q <= ref_valid_after;
      if (resp_i && !resp_last) begin
        ref_done_q[resp_idx] <= ref_done_q[resp_idx] + 2'd1;
      end
      if (alloc_i) begin
        ref_valid_q[alloc_idx] <= 1'b1;
        ref_id_q[alloc_idx]    <= alloc_id_i;
        ref_len_q[alloc_idx]   <= alloc_len_i;
        ref_done_q[alloc_idx]  <= '0;
        older_q[alloc_idx]     <= '0;
        for (int unsigned i = 0; i < Depth; i++) begin
          older_q[i][alloc_idx] <= ref_valid_after[i];
        end
      end
    end
  end

  // PROPERTIES
  int unsigned owed;  // beats still to answer

  always_comb begin
    owed = 0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (ref_valid_q[i]) owed += 32'(ref_len_q[i] - ref_done_q[i]) + 1;
    end

    if (rst_ni) begin
      // the port keeps to the room and answers only tracked IDs
      if (alloc_i) assume (room);
      if (resp_i) assume (resp_id_any);

      // a free tracker is handed out, and the tracker freed is the oldest of its ID
      if (alloc_i) assert (!ref_valid_after[alloc_idx]);
      assert (u_track.valid_q == ref_valid_q);

      // no more than the depth is accepted
      assert (count == ref_count);
      assert (room == (ref_count < CntW'(Depth)));
      assert (room_next == (ref_count_next < CntW'(Depth)));
      assert (empty == (ref_count == '0));

      // the head is the oldest tracker with its beats left, which the drain answers in turn
      if (ref_count != '0) begin
        assert (head_idx == oldest_idx);
        assert (head_id == 8'(ref_id_q[oldest_idx]));
        assert (head_left == 8'(ref_len_q[oldest_idx] - ref_done_q[oldest_idx]));
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        if (ref_valid_q[i]) assert (u_track.done_q[i] == 8'(ref_done_q[i]));
      end

      // The rest ties the design's lists to the reference, which makes the checks above inductive.
      for (int unsigned i = 0; i < Depth; i++) begin
        if (ref_valid_q[i]) begin
          assert (u_track.id_q[i] == 8'(ref_id_q[i]));
          assert (u_track.len_q[i] == 8'(ref_len_q[i]));
          assert (ref_done_q[i] <= ref_len_q[i]);
          assert (u_track.id_head_q[i] == id_first[i]);
          assert (u_track.id_tail_q[i] == id_last[i]);
          if (!id_last[i]) assert (u_track.id_next_q[i] == id_after[i]);
          if (!age_last[i]) assert (u_track.age_next_q[i] == age_after[i]);
          if (!all_oldest[i]) assert (u_track.age_prev_q[i] == age_before[i]);
        end
        assert (!older_q[i][i]);
        for (int unsigned j = 0; j < Depth; j++) begin
          if (ref_valid_q[i] && ref_valid_q[j] && (i != j)) assert (older_q[i][j] != older_q[j][i]);
          for (int unsigned k = 0; k < Depth; k++) begin
            if (ref_valid_q[i] && ref_valid_q[j] && ref_valid_q[k] && older_q[i][j] && older_q[j][k]) begin
              assert (older_q[i][k]);
            end
          end
        end
      end
      if (ref_count != '0) assert (u_track.age_tail_q == youngest_idx);

      // answered every cycle, the drain ends within one cycle per beat owed
      assert (32'(drain_beats_q) + owed <= 4 * Depth);
    end
  end

endmodule
