// Lane scrambler x^23 + x^18 + 1 holding the keystream of the next data word.
`include "ag_assert.svh"

module ag_scrambler
  import ag_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [ ScrW-1:0] seed_i,
    input  logic             load_i,     // next data word starts from seed_i
    input  logic             advance_i,  // current keystream word used
    output logic [LaneW-1:0] key_o
);

  logic [LaneW-1:0] key_q, key_d;
  logic [ScrW-1:0] state_now;
  logic [ScrW-1:0] state_start;

  // The state after a word is its last 23 keystream bits, so only the keystream is stored.
  always_comb begin
    for (int b = 0; b < ScrW; b++) begin
      state_now[b] = key_q[LaneW-1-b];
    end
  end

  assign state_start = load_i ? seed_i : state_now;

  // UNROLLED 32-BIT STEP
  always_comb begin
    logic [ScrW-1:0] state;
    logic            out;
    state = state_start;
    key_d = '0;
    for (int b = 0; b < LaneW; b++) begin
      out = state[22] ^ state[17];
      key_d[b] = out;
      state = {state[21:0], out};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else if (load_i || advance_i) begin
      key_q <= key_d;
    end
  end

  assign key_o = key_q;

  `AG_ASSERT_KNOWN(ScrKeyKnown, key_q)

endmodule
