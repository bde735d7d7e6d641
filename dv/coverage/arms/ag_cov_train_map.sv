module ag_cov_train_map
  import ag_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                own_reversed_q,
    input logic [NumLanes-1:0] rx_lanes
);

  `include "ag_assert.svh"

  // rx_lanes, set only inside the arm
  `AG_COVER(ReversedThen, own_reversed_q && rx_lanes != '0)
  `AG_COVER(ReversedElse, !own_reversed_q && rx_lanes != '0)

endmodule

bind ag_train_map ag_cov_train_map u_cov_arms (.*);
