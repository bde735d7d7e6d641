// Weighted round robin over requesters, weight 0 counted as 1.
module ag_wrr #(
    parameter int unsigned Num     = 9,
    parameter int unsigned WeightW = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic [Num-1:0]              wait_i,    // requesters and those waiting for room
    input  logic [Num-1:0]              req_i,
    input  logic [Num-1:0][WeightW-1:0] weight_i,
    input  logic                        take_i,    // the grant is used this cycle
    output logic [Num-1:0]              open_o,    // may be granted this cycle
    output logic [Num-1:0]              grant_o    // one-hot, nonzero whenever req_i & open_o is
);

  `include "ag_assert.svh"

  typedef logic [Num-1:0] vec_t;
  typedef logic [WeightW-1:0] weight_t;

  weight_t [Num-1:0] left_q;  // picks left in this round
  weight_t [Num-1:0] left_d;
  vec_t              upper_q;  // requesters after the last grant
  vec_t              upper_d;

  // ROUND END
  // The round ends only once no waiting class has picks left. A class that waits for room keeps its picks,
  // and requesters without picks are not granted until then. The open set comes from wait_i and the round
  // state alone, so it settles before req_i.
  vec_t              has_left;
  logic              new_round;

  always_comb begin
    for (int unsigned i = 0; i < Num; i++) begin
      has_left[i] = left_q[i] != '0;
    end
    new_round = (wait_i & has_left) == '0;
    open_o    = has_left | {Num{new_round}};
  end

  // PICK
  vec_t pool;
  vec_t upper;

  always_comb begin
    pool  = req_i & open_o;
    upper = pool & upper_q;
    if (upper != '0) begin
      grant_o = upper & (~upper + vec_t'(1));
    end else begin
      grant_o = pool & (~pool + vec_t'(1));
    end
  end

  // ROUND STATE
  always_comb begin
    left_d  = left_q;
    upper_d = upper_q;
    if (take_i && grant_o != '0) begin
      for (int unsigned i = 0; i < Num; i++) begin
        if (new_round) begin
          left_d[i] = (weight_i[i] == '0) ? weight_t'(1) : weight_i[i];
        end
        if (grant_o[i]) begin
          left_d[i] = left_d[i] - weight_t'(1);
        end
      end
      upper_d = ~(grant_o | (grant_o - vec_t'(1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q  <= '0;
      upper_q <= '0;
    end else if (clear_i) begin
      left_q  <= '0;
      upper_q <= '0;
    end else begin
      left_q  <= left_d;
      upper_q <= upper_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Takes by the others while a requester waits, counted from its request or the last clear. Without picks
  // left it waits for the others to use theirs, fewer than 2^WeightW each, and then for its turn in the new
  // round. Holding a round open for a class that waits for room adds no take.
  localparam int unsigned WaitBound = (Num - 1) * (2 ** WeightW) - 1;

  logic [Num-1:0][15:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Num; i++) begin
        if (clear_i || !req_i[i] || (take_i && grant_o[i])) begin
          wait_q[i] <= '0;
        end else if (take_i && grant_o != '0) begin
          wait_q[i] <= wait_q[i] + 16'd1;
        end
      end
    end
  end

  for (genvar i = 0; i < Num; i++) begin : g_wait_checks
    `AG_ASSERT(GrantWithinBound, 32'(wait_q[i]) <= WaitBound)
  end

  `AG_ASSERT(GrantOneHot, $onehot0(grant_o))
  `AG_ASSERT(GrantRequested, (grant_o & ~req_i) == '0)
  `AG_ASSERT(GrantOpen, (grant_o & ~open_o) == '0)
  `AG_ASSERT(GrantWhenRequest, ((req_i & open_o) != '0) |-> (grant_o != '0))
  `AG_ASSERT(RequesterWaits, (req_i & ~wait_i) == '0)
  `AG_COVER(RoundRestart, take_i && new_round && (req_i != '0))
  `AG_COVER(RoundHeldForRoom, ((wait_i & ~has_left) != '0) && ((wait_i & has_left & ~req_i) != '0))
`endif

endmodule
