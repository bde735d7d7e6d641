// Sender mirror of one far store: reserved credits, shared pool with caps and the bubble rule.
module ag_credit_tx
  import ag_pkg::*;
#(
    parameter int unsigned Classes = NumClasses,
    parameter int unsigned CountW = CreditCountW,
    parameter int unsigned ReturnW = CreditReturnW,
    parameter logic [Classes-1:0] Responses = ResponseClasses  // may use the last shared entry
) (
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,  // cold start, load the advertisement

    // ADVERTISEMENT
    input logic [Classes-1:0][CountW-1:0] reserved_i,
    input logic [Classes-1:0][CountW-1:0] cap_i,
    input logic [ CountW-1:0]             pool_i,

    input logic [Classes-1:0][ReturnW-1:0] return_i,  // credits returned per class

    // CONSUMPTION
    input  logic [Classes-1:0] take_i,     // one credit of this class taken now
    output logic [Classes-1:0] eligible_o,  // a credit is available this cycle

    // STATUS
    output logic [Classes-1:0][CountW-1:0] free_o,      // reserved credits not in use
    output logic [Classes-1:0][CountW-1:0] shared_o,    // shared entries held by the class
    output logic [ CountW-1:0]             pool_free_o
);

  `include "ag_assert.svh"

  localparam int unsigned PoolSumW = CountW + 4;

  typedef logic [CountW-1:0] credit_t;
  typedef logic [ReturnW-1:0] return_t;
  typedef logic [Classes-1:0] class_vec_t;

  // ADVERTISED LIMITS
  credit_t [Classes-1:0] reserved_q;
  credit_t [Classes-1:0] cap_q;
  credit_t               pool_q;

  // MIRROR STATE
  credit_t [Classes-1:0] res_free_q;  // reserved credits not in use
  credit_t [Classes-1:0] res_free_d;
  credit_t [Classes-1:0] shared_q;  // shared entries held by the class
  credit_t [Classes-1:0] shared_d;
  credit_t               pool_free_q;
  credit_t               pool_free_d;

  // RETURN STAGE
  return_t [Classes-1:0] return_q;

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
  credit_t [Classes-1:0] refill_res;
  credit_t [Classes-1:0] refill_shared;
  credit_t               refill_pool;
  credit_t [Classes-1:0] return_shared;
  return_t [Classes-1:0] return_res;

  always_comb begin
    logic [PoolSumW-1:0] pool_sum;
    logic [CountW:0] res_sum;

    pool_sum = PoolSumW'(pool_free_q);
    for (int unsigned c = 0; c < Classes; c++) begin
      return_shared[c] = (CountW'(return_q[c]) > shared_q[c]) ? shared_q[c] : CountW'(return_q[c]);
      return_res[c] = return_q[c] - return_t'(return_shared[c]);
      res_sum = (CountW + 1)'(res_free_q[c]) + (CountW + 1)'(return_res[c]);
      refill_res[c] = (res_sum > (CountW + 1)'(reserved_q[c])) ? reserved_q[c] : credit_t'(res_sum);
      refill_shared[c] = shared_q[c] - return_shared[c];
      pool_sum = pool_sum + PoolSumW'(return_shared[c]);
    end
    refill_pool = (pool_sum > PoolSumW'(pool_q)) ? pool_q : credit_t'(pool_sum);

    if (load_i) begin
      refill_res    = reserved_i;
      refill_shared = '0;
      refill_pool   = pool_i;
    end
  end

  // CONSUME
  // A message takes a reserved credit while one is left, otherwise a shared one.
  logic       take_shared;
  class_vec_t refill_has_res;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      refill_has_res[c] = refill_res[c] != '0;
    end
    take_shared = (take_i != '0) && ((take_i & refill_has_res) == '0);

    for (int unsigned c = 0; c < Classes; c++) begin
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
      for (int unsigned c = 0; c < Classes; c++) begin
        res_ge1_q[c] <= refill_res[c] >= credit_t'(1);
        res_ge2_q[c] <= refill_res[c] >= credit_t'(2);
        cap_ok1_q[c] <= (CountW + 1)'(refill_shared[c]) + 1 <= (CountW + 1)'(load_i ? cap_i[c] : cap_q[c]);
        cap_ok2_q[c] <= (CountW + 1)'(refill_shared[c]) + 2 <= (CountW + 1)'(load_i ? cap_i[c] : cap_q[c]);
      end
      pool_ge1_q     <= refill_pool >= credit_t'(1);
      pool_ge2_q     <= refill_pool >= credit_t'(2);
      pool_ge3_q     <= refill_pool >= credit_t'(3);
      taken_q        <= take_i;
      taken_shared_q <= take_shared;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      logic res_ok;
      logic cap_ok;
      logic pool_ok;

      // a shared take implies the reservation was already empty
      res_ok = (taken_q[c] && !taken_shared_q) ? res_ge2_q[c] : res_ge1_q[c];
      cap_ok = (taken_q[c] && taken_shared_q) ? cap_ok2_q[c] : cap_ok1_q[c];

      // Request classes keep one further pool entry free for a maximum response.
      if (Responses[c]) begin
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
        reserved_q <= reserved_i;
        cap_q      <= cap_i;
        pool_q     <= pool_i;
      end
      res_free_q  <= res_free_d;
      shared_q    <= shared_d;
      pool_free_q <= pool_free_d;
    end
  end

  assign free_o      = res_free_q;
  assign shared_o    = shared_q;
  assign pool_free_o = pool_free_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  class_vec_t                direct_eligible;
  logic       [PoolSumW-1:0] shared_sum;
  class_vec_t                outstanding_ok;

  always_comb begin
    shared_sum = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      direct_eligible[c] = res_free_q[c] != '0
                         || (shared_q[c] < cap_q[c]
                             && pool_free_q >= (Responses[c] ? credit_t'(1) : credit_t'(2)));
      outstanding_ok[c]  = (CountW + 1)'(return_q[c])
                         <= (CountW + 1)'(reserved_q[c] - res_free_q[c]) + (CountW + 1)'(shared_q[c]);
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
             take_shared && ((take_i & ~Responses) != '0) |-> pool_free_d >= credit_t'(1))

  for (genvar c = 0; c < Classes; c++) begin : g_class_checks
    `AG_ASSERT(ResBound, res_free_q[c] <= reserved_q[c])
    `AG_ASSERT(CapBound, shared_q[c] <= cap_q[c])
  end

  `AG_COVER(RequestStoppedByBubble, (direct_eligible == '0) && pool_free_q == credit_t'(1))
  `AG_COVER(SharedTakeBackToBack, taken_shared_q && take_shared)
`endif

endmodule
