// The R ready flag of ag_axi_sub with and without fault M28, and the receive buffer that reads it.
// depth 3
module mutant_proof
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // Every other input is left open and becomes a free signal shared by both copies. The eqy part of this
  // proof shows that the copies agree on every net but the flag, including the count it is computed from.
  logic gold_ready;
  logic fault_ready;

  ag_axi_sub gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .r_class_ready_o(gold_ready)
  );

  gt_axi_sub fault (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .r_class_ready_o(fault_ready)
  );

  // the flag reaches ag_rxbuf through wires only, on the same reset
  logic [NumClasses-1:0] class_ready;

  always_comb begin
    class_ready        = '1;
    class_ready[CLS_R] = gold_ready;
  end

  ag_rxbuf rxbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_class_ready_i(class_ready)
  );

  logic first_q = 1'b1;
  logic reset_last_q;

  always_ff @(posedge clk_i) begin
    first_q      <= 1'b0;
    reset_last_q <= !rst_ni;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (gold.r_count_next == fault.r_count_next);
  end

  // CHECKS
  // Outside reset and its first cycle the flags agree. Where they differ, the buffer holds no R message, so
  // its read choice cannot depend on the flag.
  always_comb begin
    if (!first_q && rst_ni && !reset_last_q) assert (gold_ready == fault_ready);
    if (gold_ready != fault_ready) assert (rxbuf.heads_q[CLS_R] == '0);
  end

endmodule
