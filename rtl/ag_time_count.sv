// 64-bit cycle counter with a pipelined step by a signed offset.
module ag_time_count
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              step_i,         // one-cycle pulse
    input  logic [StampW-1:0] step_offset_i,  // held from the pulse until the step is done
    output logic              step_busy_o,
    output logic [StampW-1:0] time_o
);

  `include "ag_assert.svh"

  localparam int unsigned HalfW = StampW / 2;

  // COUNTER
  // carry_q is set exactly when the low half is all ones, so the upper half adds a registered bit and
  // neither half needs more than a 32-bit adder.
  logic [HalfW-1:0] time_lo_q;
  logic [HalfW-1:0] time_hi_q;
  logic             carry_q;

  // STEP PIPELINE
  // In the pulse cycle the low half of count + 2 + offset is formed, which is the low half one cycle
  // later plus one plus the offset. Its carry, less the carry the plain count takes meanwhile, is 0 or 1
  // and goes into the upper half in the apply cycle.
  logic             apply_q;
  logic [HalfW-1:0] step_lo_q;
  logic [HalfW-1:0] step_hi_q;
  logic             step_carry_q;
  logic [HalfW+1:0] step_sum;

  assign step_sum = {2'b00, time_lo_q} + {2'b00, step_offset_i[HalfW-1:0]} + (HalfW + 2)'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q      <= 1'b0;
      step_lo_q    <= '0;
      step_hi_q    <= '0;
      step_carry_q <= 1'b0;
    end else begin
      apply_q <= step_i;
      if (step_i) begin
        step_lo_q    <= step_sum[HalfW-1:0];
        step_hi_q    <= step_offset_i[StampW-1:HalfW];
        step_carry_q <= step_sum[HalfW+1:HalfW] != 2'(carry_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_lo_q <= '0;
      time_hi_q <= '0;
      carry_q   <= 1'b0;
    end else if (apply_q) begin
      time_lo_q <= step_lo_q;
      time_hi_q <= time_hi_q + step_hi_q + HalfW'(step_carry_q);
      carry_q   <= &step_lo_q;
    end else begin
      time_lo_q <= time_lo_q + 1'b1;
      time_hi_q <= time_hi_q + HalfW'(carry_q);
      carry_q   <= time_lo_q == {{(HalfW - 1) {1'b1}}, 1'b0};
    end
  end

  assign time_o      = {time_hi_q, time_lo_q};
  assign step_busy_o = apply_q;

  // ASSERTIONS
  `AG_ASSERT(CarryMatchesLow, carry_q == &time_lo_q)
  `AG_ASSERT(
      StepCarryRange,
      step_i |-> step_sum[HalfW+1:HalfW] >= 2'(carry_q) && step_sum[HalfW+1:HalfW] <= 2'(carry_q) + 2'd1)
  `AG_ASSERT(NoStepWhileApplying, apply_q |-> !step_i)
  `AG_ASSERT(OffsetHeld, apply_q |-> $stable(step_offset_i))
  `AG_ASSERT(TimeCounts, $past(rst_ni) && !$past(apply_q) |-> time_o == $past(time_o) + 1'b1)
  `AG_ASSERT(TimeSteps, $past(rst_ni) && $past(apply_q) |-> time_o == $past(time_o) + 1'b1 + $past
                        (step_offset_i))
  `AG_ASSERT_KNOWN(TimeKnown, time_o)
  `AG_COVER(StepBackwards, apply_q && step_offset_i[StampW-1])
  `AG_COVER(StepForwards, apply_q && !step_offset_i[StampW-1] && step_offset_i != '0)
  `AG_COVER(StepLowCarry, apply_q && step_carry_q)

endmodule
