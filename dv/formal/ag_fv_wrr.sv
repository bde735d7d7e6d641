// Proof harness of ag_wrr: a requester that keeps requesting is granted within a bound of takes, and a
// class that waits through a round gets exactly its weight of picks in it.
module ag_fv_wrr #(
    parameter  int unsigned Num     = 9,
    parameter  int unsigned WeightW = 4,
    localparam int unsigned PickW   = (Num > 1) ? $clog2(Num) : 1
) (
    input logic                          clk_i,
    input logic                          clear_i,
    input logic [  Num-1:0]              wait_i,
    input logic [  Num-1:0]              req_i,
    input logic [  Num-1:0][WeightW-1:0] weight_i,
    input logic                          take_i,
    input logic [PickW-1:0]              pick       // the watched one
);

  // Takes by the others while the tracked requester waits. A requester without picks left waits for the
  // others to use theirs, fewer than 2^WeightW each, and then for its turn in the new round.
  localparam int unsigned Bound = (Num - 1) * (2 ** WeightW) - 1;
  localparam int unsigned WaitW = $clog2(Bound + 2);

  typedef logic [WaitW-1:0] wait_t;
  typedef logic [WeightW:0] picks_t;  // one bit more than a weight, so an extra pick shows

  // RESET IN THE FIRST CYCLE
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // DESIGN
  logic [Num-1:0] open;
  logic [Num-1:0] grant;

  ag_wrr #(
      .Num    (Num),
      .WeightW(WeightW)
  ) u_wrr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .wait_i  (wait_i),
      .req_i   (req_i),
      .weight_i(weight_i),
      .take_i  (take_i),
      .open_o  (open),
      .grant_o (grant)
  );

  // TRACKED REQUESTER
  // Any value in the first cycle, held from then on.
  logic [PickW-1:0] pick_q;

  always_ff @(posedge clk_i) begin
    pick_q <= pick;
  end

  always_comb begin
    if (rst_ni) begin
      assume (pick == pick_q);
    end
  end

  wait_t wait_q;
  logic  took;
  logic  took_other;

  assign took       = take_i && grant[pick];
  assign took_other = take_i && (grant != '0) && !grant[pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (clear_i || !req_i[pick] || took) begin
      wait_q <= '0;
    end else if (took_other) begin
      wait_q <= wait_q + wait_t'(1);
    end
  end

  // ROUND SHARES
  // Grants since the round started, the picks loaded then, and which classes waited in every cycle since.
  logic             round_start;
  logic             started_q;
  picks_t [Num-1:0] loaded_q;
  picks_t [Num-1:0] got_q;
  logic   [Num-1:0] waited_q;

  assign round_start = take_i && (grant != '0) && u_wrr.new_round;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      loaded_q  <= '0;
      got_q     <= '0;
      waited_q  <= '0;
    end else if (clear_i) begin
      started_q <= 1'b0;
      got_q     <= '0;
      waited_q  <= '0;
    end else if (round_start) begin
      started_q <= 1'b1;
      for (int unsigned i = 0; i < Num; i++) begin
        loaded_q[i] <= (weight_i[i] == '0) ? picks_t'(1) : picks_t'(weight_i[i]);
        got_q[i]    <= picks_t'(grant[i]);
        waited_q[i] <= wait_i[i];
      end
    end else begin
      for (int unsigned i = 0; i < Num; i++) begin
        got_q[i]    <= got_q[i] + picks_t'(take_i && grant[i]);
        waited_q[i] <= waited_q[i] && wait_i[i];
      end
    end
  end

  // PROPERTIES
  always_comb begin
    assume (32'(pick) < Num);
    if (rst_ni) begin
      assume ((req_i & ~wait_i) == '0);
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req_i) == '0);
      assert ((grant & ~open) == '0);
      assert (((req_i & open) == '0) || (grant != '0));
      assert ((req_i == '0) || (req_i != wait_i) || (grant != '0));
      assert (32'(wait_q) <= Bound);
      for (int unsigned i = 0; i < Num; i++) begin
        assert (!started_q || (got_q[i] <= loaded_q[i]));
        assert (!(round_start && started_q && waited_q[i] && wait_i[i]) || (got_q[i] == loaded_q[i]));
      end
    end
  end

endmodule
