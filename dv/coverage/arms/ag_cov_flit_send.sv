module ag_cov_flit_send (
    input logic clk_i,
    input logic rst_ni,
    input logic refresh,
    input logic sof_accept
);

  `include "ag_assert.svh"

  // launch_flagged_q
  `AG_COVER(FlaggedLaunchThen, !refresh && sof_accept)
  `AG_COVER(FlaggedLaunchElse, !refresh && !sof_accept)

endmodule

bind ag_flit_send ag_cov_flit_send u_cov_arms (.*);
