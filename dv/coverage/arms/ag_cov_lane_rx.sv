module ag_cov_lane_rx #(
    parameter int unsigned Offsets = 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [Offsets-1:0] match_q
);

  `include "ag_assert.svh"

  // first_hit, whose lowest set bit is that of match_q
  `AG_COVER(FirstHitThen, match_q != '0)
  `AG_COVER(FirstHitElse, match_q == '0)

endmodule

bind ag_lane_rx ag_cov_lane_rx #(.Offsets(Offsets)) u_cov_arms (.*);
