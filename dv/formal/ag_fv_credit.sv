// Proof harness of the head credits: the sender mirror, the far store, the owed counts and the return path.
module ag_fv_credit
  import ag_pkg::*;
#(
    parameter int unsigned Classes = NumClasses,
    parameter int unsigned Entries = RxBufDepth,  // far store
    parameter logic [Classes-1:0] Responses = ResponseClasses,
    parameter int unsigned Codes = NumCreditCodes,
    parameter int unsigned FirstDataCode = DataCodeBase,
    parameter int unsigned FirstDataClass = DataCodeClass,
    localparam int unsigned CountW = $clog2(Entries + 1),
    localparam int unsigned MsgCountW = CountW - 1,  // a return saturates below a full store
    localparam int unsigned ReturnW = MsgCountW + 1
) (
    input logic clk_i,
    input logic cold_i,  // cold start on both dies
    input logic [Classes-1:0][CountW-1:0] reserved_i,  // loaded at a cold start
    input logic [Classes-1:0][CountW-1:0] cap_i,
    input logic [CountW-1:0] pool_i,
    input logic [Classes-1:0][CountW-1:0] local_reserved_i,  // far die's thresholds
    input logic [Classes-1:0][CountW-1:0] local_cap_i,
    input logic [Classes-1:0] take_i,  // a message leaves the sender
    input logic [Classes-1:0] read_i,  // a message leaves the far store
    input logic hdr_chosen_i,  // payload flit chosen, its header return taken next cycle
    input logic hdr_take_i,  // header return sent
    input logic link_take_i,  // link credit message staged
    input logic link_spare_i,  // the staged message fills spare room and can drop
    input logic link_send_i,  // staged message sent
    input logic link_drop_i,  // staged message dropped
    input logic [Classes-1:0][ReturnW-1:0] arrive_i  // returns reaching the sender
);

  localparam int unsigned SumW = CountW + 6;

  typedef logic [CountW-1:0] count_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [CountW:0] flight_t;  // within the credits in use
  typedef logic [Classes-1:0] class_vec_t;

  // RESET IN THE FIRST CYCLE
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // SENDER MIRROR
  class_vec_t eligible;

  ag_credit_tx #(
      .Classes  (Classes),
      .CountW   (CountW),
      .ReturnW  (ReturnW),
      .Responses(Responses)
  ) u_tx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (cold_i),
      .reserved_i (reserved_i),
      .cap_i      (cap_i),
      .pool_i     (pool_i),
      .return_i   (arrive_i),
      .take_i     (take_i),
      .eligible_o (eligible),
      .free_o     (),
      .shared_o   (),
      .pool_free_o()
  );

  // OWED CREDITS AT THE FAR DIE
  logic                                        hdr_valid;
  credit_code_t                                hdr_code;
  logic         [MsgCountW-1:0]                hdr_count;
  logic                                        link_multi;
  logic                                        link_urgent;
  logic         [    Codes-1:0][MsgCountW-1:0] link_count;
  logic                                        stage_valid_q;
  logic                                        stage_spare_q;
  logic         [    Codes-1:0][MsgCountW-1:0] stage_count_q;

  ag_credit_rx #(
      .Classes       (Classes),
      .Codes         (Codes),
      .FirstDataCode (FirstDataCode),
      .FirstDataClass(FirstDataClass),
      .CountW        (CountW),
      .MsgCountW     (MsgCountW),
      .Depth         (Entries)
  ) u_rx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (cold_i),
      .head_reserved_i  (local_reserved_i),
      .head_cap_i       (local_cap_i),
      .data_reserved_i  (local_reserved_i),
      .data_cap_i       (local_cap_i),
      .freed_head_i     (read_i),
      .freed_data_i     ('0),
      .hdr_valid_o      (hdr_valid),
      .hdr_code_o       (hdr_code),
      .hdr_count_o      (hdr_count),
      .hdr_chosen_i     (hdr_chosen_i),
      .hdr_take_i       (hdr_take_i),
      .link_multi_o     (link_multi),
      .link_urgent_o    (link_urgent),
      .link_count_o     (link_count),
      .link_take_i      (link_take_i),
      .link_spare_i     (link_spare_i),
      .link_pending_i   (stage_spare_q),
      .link_back_i      (link_drop_i),
      .link_back_count_i(stage_count_q)
  );

  // FAR STORE AND RETURN PATH
  // A taken message is counted in the far store at once. Returns leave the far die in a header or in a
  // staged link message, which is either sent or, when it fills spare room, dropped and owed again. They
  // reach the sender at any later cycle in any split.
  count_t [Classes-1:0] stored_q;
  flight_t [Classes-1:0] flying_q;
  sum_t [Classes-1:0] sent;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      sent[c] = ((hdr_take_i && hdr_valid && 32'(hdr_code) == c) ? sum_t'(hdr_count) : '0)
              + ((stage_valid_q && link_send_i) ? sum_t'(stage_count_q[c]) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q      <= '0;
      flying_q      <= '0;
      stage_valid_q <= 1'b0;
      stage_spare_q <= 1'b0;
      stage_count_q <= '0;
    end else if (cold_i) begin
      stored_q      <= '0;
      flying_q      <= '0;
      stage_valid_q <= 1'b0;
      stage_spare_q <= 1'b0;
      stage_count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Classes; c++) begin
        stored_q[c] <= stored_q[c] + count_t'(take_i[c]) - count_t'(read_i[c]);
        flying_q[c] <= flight_t'(flying_q[c] + sent[c] - sum_t'(arrive_i[c]));
      end
      if (link_take_i) begin
        stage_valid_q <= 1'b1;
        stage_spare_q <= link_spare_i;
        stage_count_q <= link_count;
      end else if (link_send_i || link_drop_i) begin
        stage_valid_q <= 1'b0;
        stage_spare_q <= 1'b0;
      end
    end
  end

  // AMOUNTS LEFT OUT OF A LINK MESSAGE
  // Owed at the link take, after a header return taken in that cycle and within the count field, less what
  // the message carries. The amount is kept until a header take. A later link message replaces it with its
  // own, because that message carries or leaves out everything then owed.
  logic                         chosen_q;
  logic                         hdr_taken;
  logic                         hdr_hold;
  logic [Codes-1:0][CountW-1:0] left_out;
  logic [Codes-1:0][CountW-1:0] short_q;
  logic [Codes-1:0][CountW-1:0] short_d;

  assign hdr_taken = hdr_take_i && hdr_valid;
  assign hdr_hold  = hdr_valid && !hdr_taken;

  always_comb begin
    count_t owed_now;
    for (int unsigned k = 0; k < Codes; k++) begin
      owed_now = u_rx.owed_q[k];
      if (hdr_taken && 32'(hdr_code) == k) begin
        owed_now = owed_now - count_t'(hdr_count);
      end
      if (owed_now > count_t'({MsgCountW{1'b1}})) begin
        owed_now = count_t'({MsgCountW{1'b1}});
      end
      left_out[k] = link_take_i ? owed_now - count_t'(link_count[k]) : '0;
      if (link_take_i) begin
        short_d[k] = left_out[k];
      end else begin
        short_d[k] = hdr_taken ? '0 : short_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q <= 1'b0;
      short_q  <= '0;
    end else begin
      chosen_q <= hdr_chosen_i;
      short_q  <= cold_i ? '0 : short_d;
    end
  end

  // OFFER KEPT OVER A LINK TAKE
  // A spare-room take, or any link take beside a chosen flit, leaves out a valid offer that no header takes
  // in the same cycle. The offer must then stay unchanged until a header take, or until an urgent take
  // without a chosen flit carries every count and withdraws it.
  logic                         keep_take;
  logic                         urgent_take;  // urgent take without a chosen flit
  logic                         held_q;
  credit_code_t                 held_code_q;
  logic         [MsgCountW-1:0] held_count_q;

  assign keep_take   = link_take_i && hdr_hold && (link_spare_i || hdr_chosen_i);
  assign urgent_take = link_take_i && !link_spare_i && !hdr_chosen_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_code_q  <= '0;
      held_count_q <= '0;
    end else if (cold_i) begin
      held_q <= 1'b0;
    end else if (keep_take) begin
      held_q       <= 1'b1;
      held_code_q  <= hdr_code;
      held_count_q <= hdr_count;
    end else if (hdr_taken || link_take_i) begin
      held_q <= 1'b0;
    end
  end

  // HEADER OFFER OF THE LAST CYCLE
  logic                         pending_q;
  logic                         urgent_q;
  logic                         offer_valid_q;
  logic                         offer_taken_q;
  credit_code_t                 offer_code_q;
  logic         [MsgCountW-1:0] offer_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      urgent_q      <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_taken_q <= 1'b0;
      offer_code_q  <= '0;
      offer_count_q <= '0;
    end else begin
      pending_q     <= stage_spare_q && !cold_i;
      urgent_q      <= urgent_take && !cold_i;
      offer_valid_q <= hdr_valid;
      offer_taken_q <= hdr_taken;
      offer_code_q  <= hdr_code;
      offer_count_q <= hdr_count;
    end
  end

  // ENVIRONMENT
  sum_t adv_sum;

  always_comb begin
    adv_sum = sum_t'(pool_i);
    for (int unsigned c = 0; c < Classes; c++) begin
      adv_sum = adv_sum + sum_t'(reserved_i[c]);
    end
  end

  always_comb begin
    assume ((take_i & (take_i - 1'b1)) == '0);
    assume ((read_i & (read_i - 1'b1)) == '0);
    assume (!(link_send_i && link_drop_i));
    assume (!link_spare_i || link_take_i);
    if (rst_ni) begin
      assume (hdr_take_i == chosen_q);
      assume ((take_i & ~eligible) == '0);
      assume (!cold_i || 32'(adv_sum) <= Entries);
      assume (!(cold_i && (take_i != '0 || read_i != '0 || link_take_i || hdr_take_i)));
      assume (!((link_send_i || link_drop_i) && !stage_valid_q));
      assume (!link_drop_i || stage_spare_q);
      assume (!link_spare_i || link_multi);
      assume (!(link_take_i && stage_valid_q && !link_send_i && !link_drop_i));
      assume (!link_take_i || u_rx.owed_q != '0);
      for (int unsigned c = 0; c < Classes; c++) begin
        assume (!read_i[c] || stored_q[c] != '0);
        assume (flight_t'(arrive_i[c]) <= flying_q[c] || cold_i);
        assume (!cold_i || arrive_i[c] == '0);
      end
    end else begin
      assume (!link_take_i && !link_send_i && !link_drop_i && !hdr_take_i && !hdr_chosen_i && !link_spare_i);
      assume (take_i == '0 && read_i == '0 && arrive_i == '0);
    end
  end

  // PROPERTIES
  sum_t [Classes-1:0] in_use;  // sender's view
  sum_t [Classes-1:0] away;  // far store, owed and on the way back
  sum_t               stored_sum;
  sum_t               shared_sum;
  sum_t               loaded_sum;
  sum_t               free_sum;
  sum_t               away_sum;
  logic               shared_take;

  always_comb begin
    stored_sum = '0;
    shared_sum = '0;
    loaded_sum = sum_t'(u_tx.pool_q);
    free_sum   = sum_t'(u_tx.pool_free_q);
    away_sum   = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      in_use[c]  = sum_t'(u_tx.reserved_q[c]) - sum_t'(u_tx.res_free_q[c]) + sum_t'(u_tx.shared_q[c]);
      away[c]    = sum_t'(stored_q[c]) + sum_t'(u_rx.owed_q[c]) + sum_t'(flying_q[c]) + sum_t'(u_tx.return_q[c])
                 + (stage_valid_q ? sum_t'(stage_count_q[c]) : '0);
      stored_sum = stored_sum + sum_t'(stored_q[c]);
      shared_sum = shared_sum + sum_t'(u_tx.shared_q[c]);
      loaded_sum = loaded_sum + sum_t'(u_tx.reserved_q[c]);
      free_sum = free_sum + sum_t'(u_tx.res_free_q[c]);
      away_sum = away_sum + away[c];
    end
  end

  class_vec_t res_taken;  // last take used a reserved credit
  class_vec_t shared_taken;

  assign res_taken    = u_tx.taken_q & {Classes{!u_tx.taken_shared_q}};
  assign shared_taken = u_tx.taken_q & {Classes{u_tx.taken_shared_q}};
  assign shared_take = (take_i != '0) && ((take_i & ~u_tx.refill_has_res) == take_i);

  always_comb begin
    if (rst_ni) begin
      // within the advertisement
      assert (32'(loaded_sum) <= Entries);
      assert (u_tx.pool_free_q <= u_tx.pool_q);
      assert (sum_t'(u_tx.pool_free_q) + shared_sum == sum_t'(u_tx.pool_q));
      for (int unsigned c = 0; c < Classes; c++) begin
        assert (u_tx.res_free_q[c] <= u_tx.reserved_q[c]);
        assert (u_tx.shared_q[c] <= u_tx.cap_q[c]);
        assert (in_use[c] == away[c]);
        assert (in_use[c] <= sum_t'(u_tx.reserved_q[c]) + sum_t'(u_tx.cap_q[c]));
        assert (sum_t'(flying_q[c]) <= in_use[c]);
        assert (sum_t'(stored_q[c]) <= in_use[c]);

        // every term within the credits in use
        assert (sum_t'(u_tx.return_q[c]) <= in_use[c]);
        assert (sum_t'(u_rx.owed_q[c]) <= in_use[c]);
        assert (!stage_valid_q || sum_t'(stage_count_q[c]) <= in_use[c]);
        assert (u_tx.shared_q[c] <= u_tx.pool_q);
        assert (in_use[c] <= sum_t'(u_tx.reserved_q[c]) + sum_t'(u_tx.pool_q));
      end

      // sender's count, returns in flight and the far store add up to the advertisement
      assert (free_sum + away_sum == loaded_sum);
      assert (32'(stored_sum) <= Entries);

      // Flags of the mirror describe the state before the last take.
      for (int unsigned c = 0; c < Classes; c++) begin
        assert (u_tx.res_ge1_q[c] == (sum_t'(u_tx.res_free_q[c]) + sum_t'(res_taken[c]) >= sum_t'(1)));
        assert (u_tx.res_ge2_q[c] == (sum_t'(u_tx.res_free_q[c]) + sum_t'(res_taken[c]) >= sum_t'(2)));
        assert (u_tx.cap_ok1_q[c] == (sum_t'(u_tx.shared_q[c]) - sum_t'(shared_taken[c]) + sum_t'(1)
                                      <= sum_t'(u_tx.cap_q[c])));
        assert (u_tx.cap_ok2_q[c] == (sum_t'(u_tx.shared_q[c]) - sum_t'(shared_taken[c]) + sum_t'(2)
                                      <= sum_t'(u_tx.cap_q[c])));
        assert (!shared_taken[c] || u_tx.shared_q[c] != '0);
        assert (!shared_taken[c] || u_tx.res_free_q[c] == '0);
      end
      assert (u_tx.pool_ge1_q == (sum_t'(u_tx.pool_free_q) + sum_t'(u_tx.taken_shared_q) >= sum_t'(1)));
      assert (u_tx.pool_ge2_q == (sum_t'(u_tx.pool_free_q) + sum_t'(u_tx.taken_shared_q) >= sum_t'(2)));
      assert (u_tx.pool_ge3_q == (sum_t'(u_tx.pool_free_q) + sum_t'(u_tx.taken_shared_q) >= sum_t'(3)));
      assert ((u_tx.taken_q & (u_tx.taken_q - 1'b1)) == '0);
      assert (!u_tx.taken_shared_q || u_tx.taken_q != '0);

      // eligibility and the bubble rule
      for (int unsigned c = 0; c < Classes; c++) begin
        assert (eligible[c] == (u_tx.res_free_q[c] != '0
                                || (u_tx.shared_q[c] < u_tx.cap_q[c]
                                    && u_tx.pool_free_q >= (Responses[c] ? count_t'(1) : count_t'(2)))));
      end
      assert (!(shared_take && (take_i & ~Responses) != '0) || u_tx.pool_free_d >= count_t'(1));

      // owed counts and the header offer
      for (int unsigned k = 0; k < Codes; k++) begin
        assert (32'(u_rx.owed_q[k]) <= Entries);
        if (k >= Classes) begin
          assert (u_rx.owed_q[k] == '0);
          assert (!stage_valid_q || stage_count_q[k] == '0);
        end
      end
      if (hdr_valid) begin
        assert (32'(hdr_code) < Classes);
        assert (hdr_count != '0);
        assert (u_rx.owed_q[hdr_code] >= CountW'(hdr_count));
      end

      assert (!stage_spare_q || stage_valid_q);

      // An amount left out of a link message stays on offer until a header take returns it.
      for (int unsigned k = 0; k < Codes; k++) begin
        assert (short_q[k] == '0 || (hdr_valid && 32'(hdr_code) == k && CountW'(hdr_count) >= short_q[k]));
      end

      // An urgent take beside no chosen flit carries every count and withdraws the offer.
      if (urgent_take) begin
        assert (left_out == '0);
      end
      assert (!urgent_q || !hdr_valid);
      assert (!urgent_q || short_q == '0);

      // offer left out of a link message and while a spare-room message can drop
      assert (!held_q || hdr_valid);
      assert (!held_q || hdr_code == held_code_q);
      assert (!held_q || hdr_count == held_count_q);
      assert (!pending_q || hdr_code == offer_code_q);
      assert (!pending_q || hdr_count == offer_count_q);
      assert (!pending_q || hdr_valid == (offer_valid_q && !offer_taken_q && !urgent_q));

      // A spare-room message is picked only beside an offer that stays.
      assert (!link_multi || (hdr_valid && !hdr_take_i));

      // held offer against the module's own flag
      assert (held_q == u_rx.kept_q);
      assert (short_q == '0 || held_q);
    end
  end

endmodule
