module ag_cov_credit_rx (
    input logic clk_i,
    input logic rst_ni,
    input logic link_back_i
);

  `include "ag_assert.svh"

  // owed_back
  `AG_COVER(LinkBackThen, link_back_i)
  `AG_COVER(LinkBackElse, !link_back_i)

endmodule

bind ag_credit_rx ag_cov_credit_rx u_cov_arms (.*);
