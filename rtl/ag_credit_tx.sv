// Sender mirror of one far store: reserved credits, shared pool with caps and the bubble rule.
module ag_credit_tx
  import ag_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      load_i,  // cold start, load the advertisement
    input kind_adv_t adv_i,

    input logic [NumClasses-1:0][CreditReturnW-1:0] return_i,  // credits returned per class

    // CONSUMPTION
    input  logic [NumClasses-1:0] take_i,     // one credit of this class taken now
    output logic [NumClasses-1:0] eligible_o,  // a credit is available this cycle

    // STATUS
    output kind_mirror_t mirror_o
);

  `include "ag_assert.svh"

  localparam int unsigned ReturnW = CreditReturnW;
  localparam int unsigned PoolSumW = CreditCountW + 4;

  typedef logic [CreditCountW-1:0] credit_t;
  typedef logic [ReturnW-1:0] return_t;
  typedef logic [NumClasses-1:0] class_vec_t;

  // ADVERTISED LIMITS
  credit_t [NumClasses-1:0] reserved_q;
  credit_t [NumClasses-1:0] cap_q;
  credit_t                  pool_q;

  // MIRROR STATE
  credit_t [NumClasses-1:0] res_free_q;  // reserved credits not in use
  credit_t [NumClasses-1:0] res_free_d;
  credit_t [NumClasses-1:0] shared_q;  // shared entries held by the class
  credit_t [NumClasses-1:0] shared_d;
  credit_t                  pool_free_q;
  credit_t                  pool_free_d;

  // RETURN STAGE
  return_t [NumClasses-1:0] return_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q <= '0;
    end else begin
      return_q <= load_i ? '0 : return_i;
    end
  end

  // REFILL
  // Returns go to the shared use first and then to the reservation. The result is the state before this
  // cycle's consumption, named the refilled state below.
  credit_t [NumClasses-1:0] refill_res;
  credit_t [NumClasses-1:0] refill_shared;
  credit_t                  refill_pool;
  credit_t [NumClasses-1:0] return_shared;
  return_t [NumClasses-1:0] return_res;

  always_comb begin
    logic [  PoolSumW-1:0] pool_sum;
    logic [CreditCountW:0] res_sum;

    pool_sum = PoolSumW'(pool_free_q);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      return_shared[c] = (CreditCountW'(return_q[c]) > shared_q[c]) ? shared_q[c] : CreditCountW'(return_q[c]);
      return_res[c] = return_q[c] - return_t'(return_shared[c]);
      res_sum = (CreditCountW + 1)'(res_free_q[c]) + (CreditCountW + 1)'(return_res[c]);
      refill_res[c]    = (res_sum > (CreditCountW + 1)'(reserved_q[c])) ? reserved_q[c] : credit_t'(res_sum);
      refill_shared[c] = shared_q[c] - return_shared[c];
      pool_sum = pool_sum + PoolSumW'(return_shared[c]);
    end
    refill_pool = (pool_sum > PoolSumW'(pool_q)) ? pool_q : credit_t'(pool_sum);

    if (load_i) begin
      refill_res    = adv_i.reserved;
      refill_shared = '0;
      refill_pool   = adv_i.pool;
    end
  end

  // CONSUME
  // A message takes a reserved credit while one is left, otherwise a shared one.
  logic       take_shared;
  class_vec_t refill_has_res;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      refill_has_res[c] = refill_res[c] != '0;
    end
    take_shared = (take_i != '0) && ((take_i & refill_has_res) == '0);

    for (int unsigned c = 0; c < NumClasses; c++) begin
      res_free_d[c] = refill_res[c] - credit_t'(take_i[c] && refill_has_res[c]);
      shared_d[c]   = refill_shared[c] + credit_t'(take_i[c] && !refill_has_res[c]);
    end
    pool_free_d = refill_pool - credit_t'(take_shared);
  end

  // ELIGIBILITY FLAGS
  // Flags describe the refilled state, and the cycle after corrects them for the one message taken
  // meanwhile. This keeps the pool and cap compares off the arbiter path.
  class_vec_t res_ge1_q;
  class_vec_t res_ge2_q;
  class_vec_t cap_ok1_q;  // one more shared entry under the cap
  class_vec_t cap_ok2_q;  // two more
  logic       pool_ge1_q;
  logic       pool_ge2_q;
  logic       pool_ge3_q;
  class_vec_t taken_q;
  logic       taken_shared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_ge1_q      <= '0;
      res_ge2_q      <= '0;
      cap_ok1_q      <= '0;
      cap_ok2_q      <= '0;
      pool_ge1_q     <= 1'b0;
      pool_ge2_q     <= 1'b0;
      pool_ge3_q     <= 1'b0;
      taken_q        <= '0;
      taken_shared_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        res_ge1_q[c] <= refill_res[c] >= credit_t'(1);
        res_ge2_q[c] <= refill_res[c] >= credit_t'(2);
        cap_ok1_q[c] <= (CreditCountW + 1)'(refill_shared[c]) + 1 <= (CreditCountW + 1)'(load_i ? adv_i.cap[c] : cap_q[c]);
        cap_ok2_q[c] <= (CreditCountW + 1)'(refill_shared[c]) + 2 <= (CreditCountW + 1)'(load_i ? adv_i.cap[c] : cap_q[c]);
      end
      pool_ge1_q     <= refill_pool >= credit_t'(1);
      pool_ge2_q     <= refill_pool >= credit_t'(2);
      pool_ge3_q     <= refill_pool >= credit_t'(3);
      taken_q        <= take_i;
      taken_shared_q <= take_shared;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic res_ok;
      logic cap_ok;
      logic pool_ok;

      // a shared take implies the reservation was already empty
      res_ok = (taken_q[c] && !taken_shared_q) ? res_ge2_q[c] : res_ge1_q[c];
      cap_ok = (taken_q[c] && taken_shared_q) ? cap_ok2_q[c] : cap_ok1_q[c];

      // Request classes keep one further pool entry free for a maximum response.
      if (ResponseClasses[c]) begin
        pool_ok = taken_shared_q ? pool_ge2_q : pool_ge1_q;
      end else begin
        pool_ok = taken_shared_q ? pool_ge3_q : pool_ge2_q;
      end

      eligible_o[c] = res_ok || (cap_ok && pool_ok);
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q  <= '0;
      cap_q       <= '0;
      pool_q      <= '0;
      res_free_q  <= '0;
      shared_q    <= '0;
      pool_free_q <= '0;
    end else begin
      if (load_i) begin
        reserved_q <= adv_i.reserved;
        cap_q      <= adv_i.cap;
        pool_q     <= adv_i.pool;
      end
      res_free_q  <= res_free_d;
      shared_q    <= shared_d;
      pool_free_q <= pool_free_d;
    end
  end

  assign mirror_o = '{free: res_free_q, shared: shared_q, pool: pool_free_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  class_vec_t                direct_eligible;
  logic       [PoolSumW-1:0] shared_sum;
  class_vec_t                outstanding_ok;

  always_comb begin
    shared_sum = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      direct_eligible[c] = res_free_q[c] != '0
                         || (shared_q[c] < cap_q[c]
                             && pool_free_q >= (ResponseClasses[c] ? credit_t'(1) : credit_t'(2)));
      outstanding_ok[c]  = (CreditCountW + 1)'(return_q[c])
                         <= (CreditCountW + 1)'(reserved_q[c] - res_free_q[c]) + (CreditCountW + 1)'(shared_q[c]);
      shared_sum = shared_sum + PoolSumW'(shared_q[c]);
    end
  end

  `AG_ASSERT(TakeOneHot, $onehot0(take_i))
  `AG_ASSERT(TakeNeedsCredit, (take_i & ~eligible_o) == '0)
  `AG_ASSERT(NoTakeDuringLoad, load_i |-> take_i == '0)
  `AG_ASSERT(EligibleExact, eligible_o == direct_eligible)
  `AG_ASSERT(PoolBound, pool_free_q <= pool_q)
  `AG_ASSERT(PoolConserved, PoolSumW'(pool_free_q) + shared_sum == PoolSumW'(pool_q))
  `AG_ASSERT(ReturnWithinOutstanding, outstanding_ok == '1)
  `AG_ASSERT(BubbleKept,
             take_shared && ((take_i & ~ResponseClasses) != '0) |-> pool_free_d >= credit_t'(1))

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_checks
    `AG_ASSERT(ResBound, res_free_q[c] <= reserved_q[c])
    `AG_ASSERT(CapBound, shared_q[c] <= cap_q[c])
  end

  `AG_COVER(RequestStoppedByBubble, (direct_eligible == '0) && pool_free_q == credit_t'(1))
  `AG_COVER(SharedTakeBackToBack, taken_shared_q && take_shared)
`endif

endmodule
