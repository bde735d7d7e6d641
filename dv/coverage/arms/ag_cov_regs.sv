module ag_cov_regs #(
    parameter int unsigned NumCnt       = 1,
    parameter int unsigned NumReplayCnt = 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    det_n_wr,
    input logic                    det_n_refused,
    input logic                    share_wr,
    input logic                    share_refused,
    input logic [      NumCnt-1:0] cnt_clear,
    input logic [NumReplayCnt-1:0] replay_clear
);

  `include "ag_assert.svh"

  // det_next_o
  `AG_COVER(DetNThen, det_n_wr && !det_n_refused)
  `AG_COVER(DetNElse, !(det_n_wr && !det_n_refused))
  `AG_COVER(ShareThen, share_wr && !share_refused)
  `AG_COVER(ShareElse, !(share_wr && !share_refused))

  // cnt_q and replay_cnt_q
  `AG_COVER(CountClearThen, cnt_clear != '0)
  `AG_COVER(CountClearElse, cnt_clear == '0)
  `AG_COVER(ReplayClearThen, replay_clear != '0)
  `AG_COVER(ReplayClearElse, replay_clear == '0)

endmodule

bind ag_regs ag_cov_regs #(
    .NumCnt      (NumCnt),
    .NumReplayCnt(NumReplayCnt)
) u_cov_arms (.*);
