// Proof harness of the head credits: the sender mirror, the far store, the owed counts and the return path.
module ag_fv_credit
  import ag_pkg::*;
#(
    parameter int unsigned Entries = RxBufDepth,  // far store
    parameter logic [8:0] Active = 9'h1ff  // classes with traffic, the others stay idle
) (
    input logic clk_i,
    input logic cold_i,  // cold start on both dies
    input kind_adv_t adv_i,  // loaded at a cold start, idle classes' limits cut
    input credit_adv_t local_adv_i,  // far die's thresholds
    input logic [NumClasses-1:0] take_i,  // a message leaves the sender
    input logic [NumClasses-1:0] read_i,  // a message leaves the far store
    input logic hdr_take_i,  // header return sent
    input logic link_take_i,  // link credit message staged
    input logic link_send_i,  // staged message sent
    input logic link_drop_i,  // staged message dropped
    input logic [NumClasses-1:0][CreditReturnW-1:0] arrive_i  // returns reaching the sender
);

  localparam int unsigned SumW = CreditCountW + 6;

  typedef logic [CreditCountW-1:0] count_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [NumClasses-1:0] class_vec_t;

  // RESET IN THE FIRST CYCLE
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // IDLE CLASSES
  // The idle classes are tied to zero here rather than by assumptions, so their logic folds to constants.
  kind_adv_t                                     adv;
  logic      [NumClasses-1:0]                    take;
  logic      [NumClasses-1:0]                    read;
  logic      [NumClasses-1:0][CreditReturnW-1:0] arrive;

  always_comb begin
    adv    = adv_i;
    take   = take_i & Active;
    read   = read_i & Active;
    arrive = arrive_i;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (!Active[c]) begin
        adv.reserved[c] = '0;
        adv.cap[c]      = '0;
        arrive[c]       = '0;
      end
    end
  end

  // SENDER MIRROR
  class_vec_t eligible;

  ag_credit_tx u_tx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (cold_i),
      .adv_i     (adv),
      .return_i  (arrive),
      .take_i    (take),
      .eligible_o(eligible)
  );

  // OWED CREDITS AT THE FAR DIE
  logic                                               hdr_valid;
  credit_code_t                                       hdr_code;
  logic             [       CreditW-1:0]              hdr_count;
  logic                                               link_multi;
  logic                                               link_urgent;
  link_credit_msg_t                                   link_msg;
  logic                                               stage_valid_q;
  logic             [NumCreditCodes-1:0][CreditW-1:0] stage_count_q;

  ag_credit_rx u_rx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (cold_i),
      .local_adv_i      (local_adv_i),
      .freed_head_i     (read),
      .freed_data_i     ('0),
      .hdr_valid_o      (hdr_valid),
      .hdr_code_o       (hdr_code),
      .hdr_count_o      (hdr_count),
      .hdr_take_i       (hdr_take_i),
      .link_multi_o     (link_multi),
      .link_urgent_o    (link_urgent),
      .link_msg_o       (link_msg),
      .link_take_i      (link_take_i),
      .link_back_i      (link_drop_i),
      .link_back_count_i(stage_count_q)
  );

  // FAR STORE AND RETURN PATH
  // A taken message is counted in the far store at once. Returns leave the far die in a header or in a
  // staged link message, which is either sent or dropped and owed again, and reach the sender at any later
  // cycle in any split.
  count_t [NumClasses-1:0] stored_q;
  sum_t   [NumClasses-1:0] flying_q;
  sum_t   [NumClasses-1:0] sent;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      sent[c] = ((hdr_take_i && hdr_valid && 32'(hdr_code) == c) ? sum_t'(hdr_count) : '0)
              + ((stage_valid_q && link_send_i) ? sum_t'(stage_count_q[c]) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q      <= '0;
      flying_q      <= '0;
      stage_valid_q <= 1'b0;
      stage_count_q <= '0;
    end else if (cold_i) begin
      stored_q      <= '0;
      flying_q      <= '0;
      stage_valid_q <= 1'b0;
      stage_count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        stored_q[c] <= stored_q[c] + count_t'(take[c]) - count_t'(read[c]);
        flying_q[c] <= flying_q[c] + sent[c] - sum_t'(arrive[c]);
      end
      if (link_take_i) begin
        stage_valid_q <= 1'b1;
        stage_count_q <= link_msg.count;
      end else if (link_send_i || link_drop_i) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  sum_t adv_sum;

  always_comb begin
    adv_sum = sum_t'(adv.pool);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (Active[c]) begin
        adv_sum = adv_sum + sum_t'(adv.reserved[c]);
      end
    end
  end

  always_comb begin
    assume ((take & (take - 1'b1)) == '0);
    assume ((read & (read - 1'b1)) == '0);
    assume (!(link_send_i && link_drop_i));
    if (rst_ni) begin
      assume ((take & ~eligible) == '0);
      assume (!cold_i || 32'(adv_sum) <= Entries);
      assume (!(cold_i && (take != '0 || read != '0 || link_take_i || hdr_take_i)));
      assume (!((link_send_i || link_drop_i) && !stage_valid_q));
      assume (!(link_take_i && stage_valid_q && !link_send_i && !link_drop_i));
      assume (!link_take_i || u_rx.owed_q != '0);
      for (int unsigned c = 0; c < NumClasses; c++) begin
        assume (!read[c] || stored_q[c] != '0);
        assume (sum_t'(arrive[c]) <= flying_q[c] || cold_i);
        assume (!cold_i || arrive[c] == '0);
      end
    end else begin
      assume (!link_take_i && !link_send_i && !link_drop_i && !hdr_take_i);
      assume (take == '0 && read == '0 && arrive == '0);
    end
  end

  // PROPERTIES
  sum_t [NumClasses-1:0] in_use;  // sender's view
  sum_t [NumClasses-1:0] away;  // far store, owed and on the way back
  sum_t                  stored_sum;
  sum_t                  shared_sum;
  sum_t                  loaded_sum;
  sum_t                  free_sum;
  sum_t                  away_sum;
  logic                  shared_take;

  always_comb begin
    stored_sum = '0;
    shared_sum = '0;
    loaded_sum = sum_t'(u_tx.pool_q);
    free_sum   = sum_t'(u_tx.pool_free_q);
    away_sum   = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      in_use[c]  = sum_t'(u_tx.reserved_q[c]) - sum_t'(u_tx.res_free_q[c]) + sum_t'(u_tx.shared_q[c]);
      away[c]    = sum_t'(stored_q[c]) + sum_t'(u_rx.owed_q[c]) + flying_q[c] + sum_t'(u_tx.return_q[c])
                 + (stage_valid_q ? sum_t'(stage_count_q[c]) : '0);
      // the idle classes are proved empty below, so the sums leave them out
      if (Active[c]) begin
        stored_sum = stored_sum + sum_t'(stored_q[c]);
        shared_sum = shared_sum + sum_t'(u_tx.shared_q[c]);
        loaded_sum = loaded_sum + sum_t'(u_tx.reserved_q[c]);
        free_sum   = free_sum + sum_t'(u_tx.res_free_q[c]);
        away_sum   = away_sum + away[c];
      end
    end
  end

  class_vec_t res_taken;  // last take used a reserved credit
  class_vec_t shared_taken;

  assign res_taken    = u_tx.taken_q & {NumClasses{!u_tx.taken_shared_q}};
  assign shared_taken = u_tx.taken_q & {NumClasses{u_tx.taken_shared_q}};
  assign shared_take = (take != '0) && ((take & ~u_tx.refill_has_res) == take);

  always_comb begin
    if (rst_ni) begin
      // within the advertisement
      assert (32'(loaded_sum) <= Entries);
      assert (u_tx.pool_free_q <= u_tx.pool_q);
      assert (sum_t'(u_tx.pool_free_q) + shared_sum == sum_t'(u_tx.pool_q));
      for (int unsigned c = 0; c < NumClasses; c++) begin
        assert (u_tx.res_free_q[c] <= u_tx.reserved_q[c]);
        assert (u_tx.shared_q[c] <= u_tx.cap_q[c]);
        assert (in_use[c] == away[c]);
        if (!Active[c]) begin
          assert (u_tx.reserved_q[c] == '0 && u_tx.cap_q[c] == '0 && u_tx.res_free_q[c] == '0);
          assert (u_tx.shared_q[c] == '0 && u_tx.return_q[c] == '0 && u_rx.owed_q[c] == '0);
          assert (stored_q[c] == '0 && flying_q[c] == '0 && (!stage_valid_q || stage_count_q[c] == '0));
        end
        assert (in_use[c] <= sum_t'(u_tx.reserved_q[c]) + sum_t'(u_tx.cap_q[c]));
        assert (flying_q[c] <= in_use[c]);
        assert (sum_t'(stored_q[c]) <= in_use[c]);
      end

      // sender's count, returns in flight and the far store add up to the advertisement
      assert (free_sum + away_sum == loaded_sum);
      assert (32'(stored_sum) <= Entries);

      // Flags of the mirror describe the state before the last take.
      for (int unsigned c = 0; c < NumClasses; c++) begin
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
      for (int unsigned c = 0; c < NumClasses; c++) begin
        assert (eligible[c] == (u_tx.res_free_q[c] != '0
                                || (u_tx.shared_q[c] < u_tx.cap_q[c]
                                    && u_tx.pool_free_q >= (ResponseClasses[c] ? count_t'(1) : count_t'(2)))));
      end
      assert (!(shared_take && (take & ~ResponseClasses) != '0) || u_tx.pool_free_d >= count_t'(1));

      // owed counts and the header offer
      for (int unsigned k = 0; k < NumCreditCodes; k++) begin
        assert (32'(u_rx.owed_q[k]) <= Entries);
        if (k >= NumClasses) begin
          assert (u_rx.owed_q[k] == '0);
          assert (!stage_valid_q || stage_count_q[k] == '0);
        end
      end
      if (hdr_valid) begin
        assert (32'(hdr_code) < NumClasses);
        assert (hdr_count != '0);
        assert (u_rx.owed_q[hdr_code] >= CreditCountW'(hdr_count));
      end
    end
  end

endmodule
