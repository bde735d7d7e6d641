module ag_cov_rxbuf
  import ag_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NumClasses-1:0] rd_grant,
    input logic                  rd_issue_q,
    input logic                  rd_issue_data_q
);

  `include "ag_assert.svh"

  // rd_entry and rd_data_entry
  `AG_COVER(ReadGrantThen, rd_grant != '0)
  `AG_COVER(ReadGrantElse, rd_grant == '0)

  // rd_msg_q
  `AG_COVER(ReadDataThen, rd_issue_q && rd_issue_data_q)
  `AG_COVER(ReadDataElse, rd_issue_q && !rd_issue_data_q)

endmodule

bind ag_rxbuf ag_cov_rxbuf u_cov_arms (.*);
