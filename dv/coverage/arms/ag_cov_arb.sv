module ag_cov_arb
  import ag_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  stage_accept,
    input logic                  credit_code_hit,
    input logic                  rx_link_valid_i,
    input logic [NumClasses-1:0] wrr_grant
);

  `include "ag_assert.svh"

  // free_after
  `AG_COVER(StageAcceptThen, stage_accept)
  `AG_COVER(StageAcceptElse, !stage_accept)

  // code_return
  `AG_COVER(CreditCodeThen, credit_code_hit)
  `AG_COVER(CreditCodeElse, !credit_code_hit)
  `AG_COVER(LinkCountThen, rx_link_valid_i)
  `AG_COVER(LinkCountElse, !rx_link_valid_i)

  // data_msg and data_len
  `AG_COVER(GrantedThen, wrr_grant != '0)
  `AG_COVER(GrantedElse, wrr_grant == '0)

endmodule

bind ag_arb ag_cov_arb u_cov_arms (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stage_accept   (stage_accept),
    .credit_code_hit(rx_credit_valid_i && 32'(rx_credit_class_i) < NumCreditCodes),
    .rx_link_valid_i(rx_link_valid_i),
    .wrr_grant      (wrr_grant)
);
