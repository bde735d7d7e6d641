module ag_cov_credit_tx (
    input logic clk_i,
    input logic rst_ni,
    input logic load_i
);

  `include "ag_assert.svh"

  // cap_ok1_q and cap_ok2_q
  `AG_COVER(CapLoadThen, load_i)
  `AG_COVER(CapLoadElse, !load_i)

endmodule

bind ag_credit_tx ag_cov_credit_tx u_cov_arms (.*);
