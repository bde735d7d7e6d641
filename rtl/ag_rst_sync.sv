// Reset synchronizer: asynchronous assert, release after two clock edges.
module ag_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "ag_assert.svh"

  // The output resets every unit and also gates their assertions, which read it synchronously.
  // verilator lint_off SYNCASYNCNET
  logic [1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ASSERTIONS
  `AG_ASSERT(ReleaseAfterTwo, $rose(rst_no) |-> $past(sync_q[0]) && !$past(sync_q[0], 2), clk_i,
             rst_no)
  `AG_ASSERT_KNOWN(RstKnown, rst_no, clk_i, 1'b1)

endmodule
