module ag_cov_top (
    input logic clk_i,
    input logic rst_ni,
    input logic det_mode
);

  `include "ag_assert.svh"

  // det_keep_i of u_flit
  `AG_COVER(DetKeepThen, det_mode)
  `AG_COVER(DetKeepElse, !det_mode)

endmodule

bind ag_top ag_cov_top u_cov_arms (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .det_mode(det_cfg.det_mode)
);
