// Trained minimum N and transmit drain bound of the deterministic stream.
module ag_det_bound
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK
    input logic          link_up_i,
    input width_e        width_i,
    input logic   [15:0] one_way_i,  // RTT.one_way
    input logic          rtt_odd_i,  // RTT.rtt bit 0, the same as that of the lane round trip

    // BOUNDS
    output logic [TrainedMinW-1:0] trained_min_o,
    output logic [  DetDrainW-1:0] tx_drain_o,

    // SENDING PATH, FOR THE DRAIN CHECK
    input logic       det_accept_i,  // flagged beat accepted
    input logic [1:0] det_launch_i,  // flagged beats in the new payload flit launched now
    input logic       tx_new_ok_i,   // no replay holds new payload flits back
    input logic       nak_sent_i
);

  `include "ag_assert.svh"

  // PIPELINE TERMS
  // From acceptance to the choice of the flit, with the position of the beat in its flit's kept slots.
  localparam int unsigned WindowLat = 32'(DetShareMax) + 1;
  localparam int unsigned NakWords = 1;
  localparam int unsigned MarkerWords = 1;
  // From the choice to the take of beat 0, without the marker.
  localparam int unsigned ChoiceLat = 2;
  // From the last beat of a flit to its first message on rx_msg_o.
  localparam int unsigned ExtractLat = 2;
  localparam int unsigned SumW = 18;

  typedef logic [SumW-1:0] sum_t;

  logic up_q;
  logic load;
  sum_t beat;
  sum_t drain;
  sum_t far_one_way;
  sum_t minimum;
  logic [TrainedMinW-1:0] trained_min_q;
  logic [DetDrainW-1:0] tx_drain_q;

  always_comb begin
    case (width_i)
      WIDTH_X16: beat = sum_t'(1);
      WIDTH_X8:  beat = sum_t'(2);
      default:   beat = sum_t'(4);
    endcase
  end

  // The slave steps by half the round trip rounded down, so on an odd round trip a beat from the slave
  // reaches the master one cycle after D on the master's counter. Kept on both roles, which can change
  // after the bound is loaded.
  assign far_one_way = sum_t'(one_way_i) + sum_t'(rtt_odd_i);
  // The arrival pulse comes with the first word of the flit, one cycle before that word would complete a
  // beat, so the last beat follows 4B - 1 cycles later.
  assign drain = sum_t'(WindowLat + NakWords + ChoiceLat + LaneTxLat + MarkerWords);
  assign minimum = drain + far_one_way + 4 * beat - sum_t'(1) + sum_t'(ExtractLat + DetReleaseLat);
  assign load = link_up_i && !up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q          <= 1'b0;
      trained_min_q <= '0;
      tx_drain_q    <= '0;
    end else begin
      up_q <= link_up_i;
      if (load) begin
        trained_min_q <= (minimum > sum_t'({TrainedMinW{1'b1}})) ? '1 : TrainedMinW'(minimum);
        tx_drain_q    <= DetDrainW'(drain);
      end
    end
  end

  assign trained_min_o = trained_min_q;
  assign tx_drain_o    = tx_drain_q;

  // DRAIN CHECK
  // Every flagged beat must launch within the drain bound of its acceptance, with one cycle more for each
  // nak word beyond the first. Beats accepted before a replay or a link drop are forgiven.
`ifndef SYNTHESIS
  localparam int unsigned CheckDepth = 8;
  localparam int unsigned CheckCountW = 4;

  logic [31:0] now_q;
  logic [7:0] naks_q;
  logic [CheckDepth-1:0][31:0] accept_at_q;
  logic [CheckDepth-1:0][7:0] naks_at_q;
  logic [CheckCountW-1:0] pending_q;
  logic [CheckCountW-1:0] pops;
  logic [CheckCountW-1:0] left;
  logic [31:0] oldest_age;
  logic [7:0] oldest_naks;
  logic [31:0] allowed;

  assign pops = (CheckCountW'(det_launch_i) > pending_q) ? pending_q : CheckCountW'(det_launch_i);
  assign left = pending_q - pops;
  assign oldest_age = now_q - accept_at_q[0];
  assign oldest_naks = naks_q - naks_at_q[0];
  assign allowed = 32'(tx_drain_q) + ((oldest_naks > 8'd1) ? 32'(oldest_naks) - 1 : 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q       <= '0;
      naks_q      <= '0;
      pending_q   <= '0;
      accept_at_q <= '0;
      naks_at_q   <= '0;
    end else begin
      now_q  <= now_q + 1;
      naks_q <= naks_q + 8'(nak_sent_i);
      if (!link_up_i || !tx_new_ok_i) begin
        pending_q <= '0;
      end else begin
        for (int unsigned i = 0; i < CheckDepth; i++) begin
          if (i + 32'(pops) < CheckDepth) begin
            accept_at_q[i] <= accept_at_q[i+32'(pops)];
            naks_at_q[i]   <= naks_at_q[i+32'(pops)];
          end
        end
        if (det_accept_i && (32'(left) < CheckDepth)) begin
          accept_at_q[left] <= now_q;
          naks_at_q[left]   <= naks_q;
        end
        pending_q <= left + CheckCountW'(det_accept_i);
      end
    end
  end

  `AG_ASSERT(FlaggedLaunchInBound, pending_q != '0 |-> oldest_age <= allowed)
  `AG_ASSERT(CheckNoOverflow, pending_q < CheckCountW'(CheckDepth))
  `AG_COVER(FlaggedLaunchAtBound, pending_q != '0 && pops != '0 && oldest_age == allowed)
`endif

endmodule
